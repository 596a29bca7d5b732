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

After reset the block fills its free-page list. The fill takes 514 cycles: with the
first cycle after reset counted as cycle 0, ``STATUS.FILL_DONE`` is high from cycle
514 on. Until the fill is done, link words and trigger messages are ignored and
``busy`` is held with cause *forced*, so with ``CTRL.RUN_EN`` set and nothing else
pending ``busy`` is low from cycle 515. While the free list fills, the available
pages grow with it, so the page cause can be high in some of these cycles. Which ones
is not specified, and ``DT_PAGE`` counts them. APB accesses are served from the
first cycle after reset. Configuration registers return to their reset values on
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
  discarded up to and including the END pair or up to the next HEADER. The link
  keeps waiting for its expected header.

A header never matches if bits 11:8 of the HEADER word or bits 15:12 of the bunch
word are not zero, or if its bunch counter is ``ORBIT_LEN`` or more. Such a header
is stray. A second END or a HEADER that closes a section in the first deadline
cycle of its event wins over the deadline, so the section gets no TIMEOUT flag
(see Timeout).

The event after the expected one is the next L1-accepted event, whether or not the
link is in its mask. If it is outside the mask or past its deadline, it closes at
once without a section after the expected event has closed with MISSING, and the
header is stray.

Events that a link closes without a section (outside its mask, or past their
deadline without a header) are closed in queue order, one per cycle. A header is
compared with the first expected event that is not closed this way, however many
come before it. The check waits while the link is still closing such events, and the
words that arrive meanwhile are held and belong to the section if the header
matches. The wait is given up, and the header is stray with every word after it,
when any of these comes first:

* a HEADER;
* a fifth payload word to be stored, or an eighth word other than IDLE or HEADER;
* no expected event is left.

Both limits count the words after the second header word, so the HEADER and the two
header words are not counted. A payload word dropped after the cap or between the
END words counts toward the eight words but not the five. The END words count too,
and a second END that is the eighth word gives the header up. Words after the END
pair are not counted, because nothing is held after it.

Eight slots leave at most six events in front of the header's own event when it
follows a section of the link. That section closes in the cycle of the HEADER, or in
the cycle after it if its own check was still waiting then, and the events in front
close one a cycle after it. With its copies there, the check therefore waits for
these closes for at most five cycles and holds at most four words, so neither word
limit can end this wait. The next HEADER can. Behind a section of exactly five words
it ends the wait when the last close in front comes later than the fifth cycle after
the section's HEADER, which takes six events in front, or five behind a section that
closed in the cycle after the HEADER.

A header is checked in the cycle after its second header word and, while the check
waits, again in every later cycle. A check made in cycle *t* uses the copies and
sees the deadlines with which a word presented in cycle *t - 1* is checked (see
below), and that word is the last one that can end its wait, so a word counts toward
the limits above only if the check made in the cycle after it still waits. A header
whose second header word comes before the first deadline cycle of the expected event
is therefore compared with that event. A link closes an event in these cycles:

* A section that ends on its END pair closes in the cycle after the second END word.
  If its check still waits then, it closes in the cycle in which the check opens it.
* A section closed by a HEADER (flag NO_END) closes in the cycle after the HEADER.
* A section closed by its deadline (flag TIMEOUT) closes in the cycle after the first
  deadline cycle of its event. So does an expected event that reaches its deadline
  without a header (flag MISSING).
* For a header ahead by one, the expected event closes with MISSING in the cycle of
  the check that finds the header ahead by one.
* An event that closes without a section (outside the mask, or past its deadline)
  closes in the cycle after the close before it, or in the cycle after its L1A is
  acted on if the link had no expected event then.
* A link reset closes an open section with flag RESET in cycle A + 1 of the reset.

A section consumed after the cap or a reject closes like any other. Two exceptions
delay closes without a section. No such close is made in the cycle in which a header
that can never match is checked, so a close due in that cycle is made in the next
one. During a link reset no close is made after the RESET close, and the closes
resume in the cycle after the link's bit of ``STATUS.LINK_RESET_ACTIVE`` falls.

A link compares headers with its own copies of two events, which the event
controller sends to all links. It keeps them in two places, in queue order. The
*window* is the first event from the expected one on that the link does not close
without a section, and the other place holds the next such event after the window.
The window stays on the expected event until that event closes, also while its
section is open, so the copy of the expected event is there for the whole section. A
pointer runs ahead of the window, one event a cycle, past the events that the link
closes without a section. The link *takes* the event that the
pointer stands on as soon as one of the two places is free. This includes the cycle
in which the window's event closes, in which the next event becomes the window and
the pointer's event takes the freed place.

The controller sends the copies on two buses. The last L1-accepted event is on the
accept bus from the cycle after its L1A is acted on until the cycle after the next
L1A is acted on. An event that a link asks for goes out on the copy bus within eight
cycles of the cycle after the link takes it. When an L1A replaces an event on the
accept bus that a link still asks for, that event goes out on the copy bus in the
cycle after, ahead of the others, so each such resend can put another event back by
a cycle. The copy bus sends no event that is past its link deadline. A link loads one
copy a cycle, that of the copy bus first, and a copy that it takes in the cycle in
which its window's event closes from the next cycle on.

The check also waits, under the rules above, while a copy that it compares with is
still missing. The copy of an event that the link takes in cycle *t* is there for
every word that arrives at the link in or after the cycle given here:

* *t*, if the event is on the accept bus in cycle *t*;
* *t + 1* instead, if the link takes it in the cycle in which its window's event
  closes, or if the copy bus brings the link its other copy in cycle *t*;
* *t + 2* instead, if in addition an L1A acted on in cycle *t* replaces the event on
  the accept bus;
* *t + 9*, if the event is not on the accept bus in cycle *t*, one cycle later for
  each resend of another event in between.

A front end that sends one section for each L1-accepted event, in L1-accept order,
never loses a section this way, also when its sections are as short as five words,
follow each other without a gap and start in the cycle after the L1A of their event.
The section of an event outside the link's mask is stray but still counts for this.
A front end that sends nothing for events outside the link's mask is also served
with every copy in time, and is bounded only by the closes in front of a header
(see above).

A header that is not of the expected event needs the copy of the event after the
expected one. If the link does not close that event without a section, the link has
taken it into its second place under the rules above, at the latest in the cycle of
the close that made it the event after the expected one, so every word from the
ninth cycle after that close is checked with its copy, or earlier under the rules
above. After a wait in which the second place fetched a copy for an earlier header
(see below), every word from the ninth cycle after the check that ended that wait is
checked with it instead. If the word that ends the wait arrives before the copy, the
header can be given up as stray. This can happen only when its HEADER arrives no
later than the third cycle after that close or after the end of such a fetch.

If the link closes the event after the expected one without a section, it holds no
copy of that event. The second place then fetches it for this check, from the first
check that finds the header not of the expected event and for as long as the check
waits, and fetches its own event again afterwards. Every word from the ninth cycle
after that first check is checked with the copy. On an idle copy bus the check made
three cycles after the first one already has it, and the check made two cycles after
it if the event is on the accept bus then. While it fetches, the link takes no other
event into the second place. Afterwards the copy of its own event is there for every
word from the ninth cycle after the check that ends the wait, and an event that the
pointer stood on meanwhile counts as taken in the cycle after that check. If the word
that ends the wait arrives earlier, the header can be given up as stray, and the
expected event then stays expected. Otherwise the header is decided as above.

When a header ahead by one is given up as stray for a missing copy, the expected
event either stays expected or closes with MISSING in the cycle of that check.

A check that waits for a copy is decided with the events as they stand when the copy
arrives, so an event in front can reach its deadline meanwhile and change the
outcome.

A HEADER always ends whatever the link is doing. An open section closes with flag
NO_END, also when it is being consumed after the cap or a reject. A stray header
being consumed is abandoned. The HEADER is then processed as above. A HEADER whose
two header words are interrupted by a control word other than IDLE is abandoned and
counted as a stray word, and the interrupting word is processed.

Stray words
~~~~~~~~~~~

Every word other than IDLE that a link discards outside a recognised section counts
once as a stray word (``LINK_ERR[n][6]``). These are:

* a stray header (its HEADER word counts once) and the words after it up to its END
  pair or the next HEADER;
* a HEADER whose header words are interrupted (see Header check);
* words between sections, and words after a deadline has closed the section, up to
  the next HEADER;
* every word during a link reset, and after it up to the next HEADER.

Words consumed inside a recognised section (after the cap, after a reject, or
between the END words) are not stray. The counts of a header found stray by a
waiting check, and of the words it held, are paid at one a cycle together with every
other stray count. While stray words arrive in every cycle the owed counts stay
behind, and each later stray word is counted late by as many cycles as counts are
owed, until a cycle without a stray word. No count is lost.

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

Every event gets a link deadline when it is L1-accepted. Its age since the L1A is
counted like the age since the L0, from the cycle in which the L1A was presented.
The first deadline cycle is the cycle after the one in which this age reaches
``LINK_TIMEOUT``, and the links see the deadline from then on. For example, with
``LINK_TIMEOUT`` at 100 and an L1A presented in cycle *p* with ``bc_strobe`` high,
the age reaches 100 in cycle *p + 199* and the first deadline cycle is *p + 200*
(*p + 201* if ``bc_strobe`` is low in *p*). With ``LINK_TIMEOUT`` at 0 the age is 0
in cycle *p* itself, so the first deadline cycle is *p + 1*, the cycle in which the
L1A is acted on, whatever ``bc_strobe`` is. Every link in the mask of such an event
then closes it with flag MISSING and no section, and its header is stray.

From the first deadline cycle of its expected event, a link closes the section with
what it has stored, with flag TIMEOUT (or MISSING if no header of that event came),
and discards words up to the next HEADER as stray words. A dead link therefore
closes its overdue events back to back and holds no event for longer than one
timeout after its L1A.

A data word in the first deadline cycle is not stored. The section closes with
TIMEOUT, and the word is discarded and counted as a stray word. A HEADER or the
second END in that cycle wins over the deadline instead (see Header check). A
HEADER whose header words are under way in the first deadline cycle belongs to a
later event, so it is kept and checked as usual.

Reject
~~~~~~

If the expected event is L2-rejected (or its L2 times out) while its section is open,
the link stops storing, consumes words up to the END pair and closes the section
with what it stored before the reject. A rejected event's header is still
recognised, so its data never counts as stray. If the reject is known before the
header is checked, nothing is stored and the section closes with length 0 on its END
pair. A link stores no payload word presented in or after the cycle in which the
reject is acted on, which is the cycle after an L2R is presented or the cycle in
which an L2 timeout is found.

Disabled link
~~~~~~~~~~~~~

The link mask of an event is ``LINK_EN`` at its L0. A link outside the mask closes
that event at once with no section, and its header for that event, if any, is stray.

Section closes
~~~~~~~~~~~~~~

Every event a link takes off its queue gets exactly one close, with or without a
section, and a link passes its closes to the descriptor store in queue order. A
section with data keeps line 0 of its first page free, so its payload starts at line 1
of that page, and a section of ``n`` payload words uses ``ceil((n + 4) / 128)``
pages. At the close the link writes the close line to line 0 of the first page,
after the last data line of the section.

.. list-table:: Close line, line 0 of the first page of a section with data
   :header-rows: 1

   * - bits
     - field
   * - 31:0
     - section CRC (see below)
   * - 43:32
     - length in payload words
   * - 51:44
     - section flags
   * - 63:52
     - zero

The record of a close goes to the descriptor store only after its close line has
been written to event memory and every chain write of the section has been taken.

.. list-table:: Close record
   :header-rows: 1

   * - field
     - value
   * - slot
     - slot of the event
   * - has_data
     - the section stored words and has a close line
   * - first_page
     - first page of the section, meaningful with has_data
   * - flags
     - section flags of a close without data, zero with has_data
   * - claim_return
     - unused claim: ``ceil((LINK_CAP + 4) / 128)`` less the pages used, or the whole
       claim for a close without data, or zero for a link outside the event's mask

Every close waits for the descriptor store, and a close with data also waits for its
close line, while the link goes on taking words. A link holds up to eight closes (one
for each slot), with or without data, so twelve links closing empty sections or
events outside their masks back to back never lose a close and never stall. The
design notes give the bound, and an assertion checks that no close is dropped. A
link reset writes a close line that is still queued and then passes its record on.
Run clear and ``rst_n`` drop it with the rest of the link state.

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
There is no backpressure. A message is taken when ``CTRL.RUN_EN`` is set and the
free-list fill is done in the cycle in which it is presented. It is registered at the
port and acted on in the next cycle, so every rule below that names the cycle of a
message means the cycle in which it is presented.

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

An L0 that is taken gets the lowest free slot (the slots are numbered 0 to 7, and a
slot is free as given under Reserves and busy) and starts waiting for its L1
decision. An L1A moves it to the ordered event queue, where the links collect its
data, and it then waits for its L2 decision. An L1R ends it. An L2A makes it a
readout, an L2R a discard. Readouts and discards are executed strictly in queue
order, which is L1A order.

Windows and timeouts are counted in bunches from the L0:

* an L1 decision is expected from ``L1_WINDOW.MIN`` to ``L1_WINDOW.MAX`` bunches, and
  an event without one after ``L1_TIMEOUT`` bunches has timed out;
* an L2 decision is expected from ``L2_WINDOW.MIN`` to ``L2_WINDOW.MAX`` bunches, and
  an event without one after ``L2_TIMEOUT`` bunches has timed out.

The *age* of an event in a cycle is the number of cycles with ``bc_strobe`` high
from the cycle in which its L0 was presented up to, but not including, that cycle.
A decision is judged with the age of its event in the cycle in which the decision
is presented.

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

Every message taken makes one entry in the trigger log, with its violation code or
code 0 if it has none, and every timeout makes one entry of its own. Every entry
with a code other than 0 is a violation. It is counted per code in ``VIOL_COUNT``,
raises ``IRQ_STATUS.VIOLATION`` and, if its bit is set in ``HALT_MASK``, halts the
run.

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
     - L0 event counter not the previous L0's plus one (modulo 2^24), see below
     - L0 taken, trigger status bit 2
   * - 11
     - L0_BUSY
     - L0 while ``busy`` has been high for more than ``REACTION_TIME`` bunches, judged
       as in Reserves and busy
     - L0 taken if resources allow, trigger status bit 3
   * - 12
     - L0_NO_RES
     - L0 with no free slot or fewer available pages than its claim
     - L0 refused
   * - 13
     - BAD_TYPE
     - kind 5 to 7
     - dropped

A message gets one code. An L0 gets the first that applies of L0_NO_RES, L0_BUSY
and EVT_SEQUENCE, and a taken L0 still carries both of its trigger status bits.
BAD_TYPE is checked before CLUSTER. The previous L0 of the EVT_SEQUENCE check is the
last L0 that passed the BAD_TYPE and CLUSTER checks, whether it was taken or refused.
An L0 dropped for its cluster does not change it. The first L0 after reset, after a
run clear or after ``RUN_EN`` rises is never an EVT_SEQUENCE violation.

A decision is matched by its event counter, and its bunch and orbit counters are
compared with the matched event only. A MISMATCH changes nothing, and older events
do not time out because of it. An event times out in the first cycle in which its
age in bunches reaches the timeout, and a decision presented in that cycle finds it
timed out (an L1 decision is then an ORPHAN, an L2 decision a DUPLICATE). An event
can time out at a level only from the cycle in which it reaches that level, which is
the cycle in which its L0 or its L1A is acted on. With ``L1_TIMEOUT`` at 0 an event
therefore times out in the cycle after its L0 is presented, and an event whose age
has reached ``L2_TIMEOUT`` in the cycle in which its L1A is acted on times out at L2
in that cycle. Windows include both limits. The link deadline is counted from the
L1A (see Timeout).

An L0 that is refused or dropped has no event. Its later decisions are orphans and
its link data is stray. A halt holds ``busy`` with cause *halt* until software
writes ``CMD.HALT_CLEAR`` (see Recovery). Trigger messages are still processed
during a halt.

Log entries
~~~~~~~~~~~

The entry of a message presented in cycle *n* is made in cycle *n+1*, so there is at
most one entry a cycle. A timeout found in cycle *n* (its age reaches the timeout,
or a decision presented in cycle *n* times it out as an older event) waits from
cycle *n+2*. In every cycle without a message entry, that is, a cycle after one in
which no message was presented, one waiting timeout is entered if any waits. The
waiting timeouts are entered in rotation over the slots. Each entry is made for the
first slot above the slot of the last timeout entry whose timeout waits, wrapping
from slot 7 to slot 0, so the slot of the last entry is taken again only when no
other slot waits. After a reset or a run clear the rotation starts at slot 0, and the
first entry is made for the lowest waiting slot. While a timeout waits, at most seven
other timeout entries are made, so it is entered in one of the first eight cycles
without a message entry from cycle *n+2*. The slot of an event whose timeout waits
is not free until the entry is made. An entry is made in its cycle whether or not the
log writes it, so a timeout entry that the frozen log does not write frees its slot
just as a written one does.

A message entry carries the code, kind, event counter and bunch counter of the
message. A timeout entry carries code 3 (L1_TIMEOUT) or 4 (L2_TIMEOUT), kind 0 and
the event and bunch counters of the event that timed out. The row layout is given
under Trigger-message log.

The time stamp is the number of cycles before the cycle of the entry in which
``CTRL.RUN_EN`` was set, taken modulo 2^21. The cycles are counted from cycle 0
after a reset (see Clock, reset and start-up), or from cycle A + 6 of the last run
clear, in which the units leave reset (see Run clear steps). So after a run clear
the count includes the fill and cycle D, just as it includes the fill after a
reset. ``CMD.COUNTER_CLEAR`` does not clear it. The full message of an entry (orbit
counter, class mask and cluster) goes with it to the first-violation registers, and
for a timeout entry these fields are zero. An entry whose code is set in
``HALT_MASK`` halts the run in the cycle of the entry, as an L0 that crosses a
threshold is decided in its cycle. For a message presented in cycle *n*,
``STATUS.HALTED``, busy cause *halt* and ``busy`` are high from cycle *n+2*, and
``DT_HALT`` counts from *n+2*.

Reserves and busy
-----------------

The claim of a link is ``ceil((LINK_CAP + 4) / 128)`` pages, the most that a section
of the cap uses with its close line (see Event memory), and the claim of an event is
the sum of the claims of the links in its mask. At the default cap of 1024 words a
link claims 9 pages and an event of twelve links 108. The block keeps the number of
free slots and the number of *available* pages, which is the number of free pages
less the part of the claims of the events in flight that has not yet been used.
Every link holds four spare pages, and a section fills a spare first. A page is
taken from its event's claim when the allocator grants the link a new spare to
replace the one used, not when the section starts to fill it. Charging at first use instead would
count a page that is still owed to a link as available, and the reserve could go
negative. When a section closes, its unused claim is returned. When an event ends at
L1 (reject or timeout), its whole claim is returned.

An L0 is taken when a slot is free and the available pages cover its claim. Its
link mask and claim are those of ``LINK_EN`` in the cycle in which the L0 is
presented. A slot is free once its event has ended and its timeout, if it had one,
has been entered in the log. ``busy`` is the OR of these causes, each visible in
``STATUS.BUSY_CAUSES``:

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
     - available pages fewer than the claim of ``LINK_EN`` plus ``RESERVE.PAGE``
   * - 2
     - halt
     - a violation in ``HALT_MASK`` occurred and no halt clear followed
   * - 3
     - forced
     - ``RUN_EN`` clear, ``FORCE_BUSY`` set, or free-list fill not done
   * - 4
     - recovery
     - a builder reset, link reset or run clear is in progress

The *counts after cycle n* are the free slots and available pages with every L0,
L1 decision and timeout acted on, and every section close, page free and slot
acknowledge made, up to the end of cycle *n*. The one exception is the claim of an
event that ends at L1 in cycle *n*, which is returned only after cycle *n+1*. An
event ends at L1 in the cycle in which its L1R is acted on, and its slot is then
free after cycle *n*. An event whose L1 timeout is found in cycle *f* (see Log
entries) ends at L1 in cycle *f+1*, so its claim is returned after cycle *f+2*
whenever the timeout is entered. Its slot is free after the cycle of the entry,
which is cycle *f+2* at the earliest. The slot of an event whose L2 timeout waits is
free after the later of the cycle of its slot acknowledge and the cycle of its
entry. An L0 presented in cycle *n* is acted on in cycle *n+1* and is taken or
refused against the counts after cycle *n*.
``busy`` in cycle *n+2* is computed from the counts after cycle *n*, less the slot
and claim of that L0 if it is taken, and from the causes halt, forced and recovery
as they are in cycle *n+1*, where a halting violation entered in cycle *n+1* already
counts (see Log entries). The page cause uses the claim of ``LINK_EN`` in cycle
*n*. So when an L0 brings a count to its threshold, ``busy`` is high from the second
cycle after the L0 is presented, which is the next bunch crossing. A slot or pages
returned in cycle *n* can lower ``busy`` from cycle *n+2*. An L0 beyond the reserves
is refused, so no count goes negative. The thresholds use ``RESERVE`` as it is in
cycle *n+1*, like the other causes, so a write of ``RESERVE`` with its first access
cycle A1 acts on ``busy`` from A1 + 2 and a write of ``LINK_EN`` from A1 + 3.

Return timing
~~~~~~~~~~~~~

Trigger messages and register writes set the counts and causes to the cycle, as
above. The cycle in which a section close, a page free or a slot acknowledge reaches
the counts depends on memory arbitration and on the builder, and is bounded as
follows. A testbench checks ``busy`` and the L0 decisions against every timing inside
these bounds.

.. list-table::
   :header-rows: 1

   * - return
     - not before
     - at the latest
   * - unused claim of a section
     - the cycle in which the word that closes the section is presented (or the
       link deadline is seen)
     - 48 cycles after that cycle
   * - a page of an event that is read out
     - the cycle in which the event is complete (L2 accept acted on and every
       section closed), and the transfer of the fragment word 64 words before the
       last payload word taken from that page, because the builder reads payload at
       most 64 words ahead of the stream
     - 32 cycles after the transfer of the last payload word taken from that page
   * - the slot of an event that is read out
     - the cycle in which the event is complete
     - 32 cycles after the transfer of the last word of its fragment
   * - the pages and slot of a discarded event
     - as above
     - ``64 + 20 P`` cycles after the builder takes the discard, with ``P`` its pages
       counted as under Builder reset
   * - the rest of the pages and the slot of a fragment cut by a builder reset
     - cycle A + 1 of the reset
     - cycle D of the reset

The last payload word taken from a page is the fragment word that holds the last
payload word stored in that page (see Event memory). The END and CRC words of a
section are taken from no page. The builder reads the close lines of an event ahead
of its payload, and it may read them while the fragment before it is still on the
stream. These reads return no page and do not count in the 64 words.

The builder takes the commands in queue order. It takes none while it is held in
reset, by ``rst_n`` or a run clear, or in the first cycle after that. It takes a
discard no later than the latest of these: 48 cycles after its event is complete, the
latest return of the slot of the command before it (see the table), and the end of
the last builder reset. It has taken a readout at the latest in the cycle in which
the first word of its fragment is transferred.

Each L0 is judged against ``busy`` as it was in the cycle in which the L0 is
presented, for ``L0_WHILE_BUSY`` and for the L0_BUSY check. The *busy age* of that
cycle is the number of cycles with ``bc_strobe`` high from the cycle in which
``busy`` rose up to, but not including, the cycle of the L0, and the L0 is an
L0_BUSY violation if the busy age is more than ``REACTION_TIME``. For example, with
``REACTION_TIME`` at 0, an L0 in the cycle in which ``busy`` rises is absorbed, and
the next L0 one bunch later is a violation.

The reserves cover the L0s that the central trigger can still send after ``busy``
rises. With L0s at least one bunch apart, an L0 that is not an L0_BUSY violation is
one of at most ``REACTION_TIME + 1`` L0s after the one that raised ``busy``. A reserve
of *k* slots (``RESERVE.SLOT = k``) and *k* event claims (``RESERVE.PAGE`` at least *k*
times the claim of ``LINK_EN``) takes *k* such L0s, so it covers a reaction time of
*k - 1* bunches. The default reserve of one slot and one claim (``RESERVE.PAGE``
108, the claim of twelve links at the default cap) covers ``REACTION_TIME`` 0. With
a longer reaction time and a smaller reserve, the L0s past the reserve are refused
with L0_NO_RES, which is reported ahead of L0_BUSY.

Event memory
------------

Event memory has 512 pages of 256 bytes (128 words, 32 lines of 64 bits). Page
``p``, line ``l`` is stored in bank ``(p + l) mod 8`` at row ``4p + l/8``, so
consecutive lines go to consecutive banks.

A section with data keeps line 0 of its first page for its close line, and its
payload fills the pages from line 1 on, four words per line. The close line holds
the section CRC, the length and the flags, and it is written when the section
closes, after its last payload line. A section of ``n`` payload words therefore uses
``ceil((n + 4) / 128)`` pages: words 0 to 123 go to its first page and every further
page holds 128 words, so a section that ends exactly at the end of a page uses no
further page. A section of length 0 uses no page and has no close line.

Every page is owned by exactly one of: the free list, the allocator's prefetch queue,
a link's four spare pages, an open or stored section, or the builder. Pages return to
the free list when the builder has read them or walked a discarded section.
``PAGES.FREE`` counts the pages in the free list and the prefetch queue.

After reset the allocator writes all 512 pages into the free list and gives every
link its four spare pages, whatever ``LINK_EN`` says. The spares are not counted as
free, so at idle once ``STATUS.FILL_DONE`` is set ``PAGES`` reads 464 (512 less 48)
as free and as available pages. A run clear is a reset of the core units, so the
allocator drops its prefetch queue, the spares and every chain, and fills the free
list again exactly as after ``rst_n``.

The allocator grants at most one page a cycle. The *residue* of page ``p`` is
``p mod 8``, the bank of its line 0, and each residue has 64 pages. Grants rotate over
the residues of the free pages, so sections that start together do not start in one
bank. The rule a testbench can check is this one: if every residue has at least six
free pages from the fourth grant before a run of eight consecutive grants until the
last grant of that run, the eight granted pages have eight different residues. Which
link gets which page, and the order of grants outside that rule, is free.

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

The cluster and the class mask are those of the L0. The trigger status bits are
listed with the violations: bit 0 L1 outside its window, bit 1 L2 outside its window,
bit 2 event counter out of sequence, bit 3 L0 while busy.
The length is the number of payload words stored.

After the header come the sections of the links in the mask, in link order. The
section of a link with length ``n`` is ``ceil(n/2) + 2`` words:

#. ``ceil(n/2)`` payload words, word ``j`` being ``{payload[2j+1], payload[2j]}``,
   with ``16'h0000`` as the upper half of the last word when ``n`` is odd;
#. one END word ``32'h2000_2000``;
#. the section CRC of that link as computed at the input (see Section CRC and
   flags).

A link in the mask with length 0 sends no payload word, so its END word and its CRC
word follow at once. That CRC word is the CRC of an empty section, ``32'h2267_B934``.
A fragment of an event with link mask ``M`` therefore has ``23 + sum(ceil(n/2) + 2)``
words, the sum taken over the links in ``M``.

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

Cut fragments
~~~~~~~~~~~~~

A builder reset or a run clear can cut the fragment that is being read out. The
words of that fragment already queued for the stream are still sent in order, and
they are followed by an abort trailer in place of the rest of the fragment:

.. list-table::
   :header-rows: 1

   * - word
     - contents
   * - T0
     - ``{8'h5A, 7'h0, 1'b1, word count[15:0]}``, counting every word sent of the
       fragment, the three trailer words included
   * - T1
     - zero (the CRC checks of a cut fragment are not reported)
   * - T2
     - fragment CRC over every word sent, from H0 to T1

A cut fragment is therefore a prefix of the fragment that its event would have had,
of at least one word, followed by the abort trailer. How long the prefix is cannot
be seen at the ports and is free. The event is not sent again. The abort trailer
obeys ``rdo_ready`` and ``pause`` like any other word, and nothing waits for it
inside the block. If no fragment is being read out, nothing is cut.

Run clear
~~~~~~~~~

The readout stream is not reset by a run clear. The DAQ sees the following:

* A fragment that has started on the stream continues with its queued words and
  the abort trailer, at the pace of ``rdo_ready``.
* A fragment that is queued but has not started, because ``pause`` acts, is held
  with its abort trailer and is sent whole, as a cut fragment, once ``pause`` lets
  it start.
* A fragment whose trailer was queued before the run clear is sent unchanged.
* No word of an event that had not started its readout is sent. Every such event
  is dropped with the rest of the events in flight.

After the abort trailer the stream is idle until an event of the new run is read
out. While the DAQ holds the stream, the run clear goes ahead and ends without
waiting for it.

Builder reset
-------------

Writing ``CMD.BUILDER_RESET`` restarts the builder without stopping the run.
``STATUS.BUILDER_RESET_ACTIVE`` and busy cause *recovery* are high until it is done.
A discard in progress runs to its end first. The readout in progress, if any, is cut
as described under Cut fragments, and the rest of its pages are returned. Events
whose readout has not started stay queued and are sent whole after the reset. A
readout has started when the readout interface has taken the first word of its
fragment from the builder, which it does at the latest in A + 1. On an idle stream
with ``rdo_ready`` high and ``pause`` low, that is a fragment whose first word is
presented in A + 2 or earlier. At
most one readout is in progress at any time, so a builder reset cuts at most one
fragment, and every other accepted event is sent whole and in order.

The reset never waits for the DAQ. ``STATUS.BUILDER_RESET_ACTIVE`` falls at most
``200 + 20 P`` cycles after it rises, whatever ``rdo_ready`` and ``pause`` do, where
``P`` is the number of pages of the event whose fragment is cut and of the event
being discarded (``ceil((len + 4) / 128)`` for each of their sections with data, the
page of the close line included). ``P`` is at most 408, so a builder reset takes at
most 8,360 cycles. The abort trailer can still be
waiting on the stream when the reset is done.

Link reset
----------

Writing a bit of ``LINK_RESET`` resets that link's receiver without touching the
others. The link discards its input, writes out the lines it holds, closes an open
section with flag RESET and starts over at its next expected header. Its bit in
``STATUS.LINK_RESET_ACTIVE`` and busy cause *recovery* are high until it is done. A
link reset is done (cycle D under Recovery) at the latest in cycle A + 64, whatever
the memory arbiter and the other links do.

The reset acts on the link word presented in the access phase A of the write and on
every later one. From that word until ``STATUS.LINK_RESET_ACTIVE`` falls, every word
is discarded and every word other than IDLE counts as a stray word. A header in
progress is dropped without a count of its own, while a header whose check waits
counts as a stray header with the words after it. After the reset the link discards
words up to its next HEADER, also as stray words.

Recovery
--------

Link reset, builder reset, run clear and halt clear are recovery requests. They are
written to ``LINK_RESET`` and ``CMD`` and run one at a time in the recovery
controller. ``STATUS.RECOVERY_BUSY`` is high from the cycle after the access phase
of the write that carries a request until that request is done.

A write to ``CMD`` or ``LINK_RESET`` is refused with ``PSLVERR``, and none of its bits
has any effect, when

* it carries a request while ``STATUS.RECOVERY_BUSY`` is set, or
* it sets more than one of ``CMD.HALT_CLEAR``, ``CMD.BUILDER_RESET`` and
  ``CMD.RUN_CLEAR``.

A write without a request (``COUNTER_CLEAR`` or ``SNAPSHOT`` alone, or zero) is never
refused for these reasons. The bits set in one ``LINK_RESET`` write are a single
request: those links are reset together and the request is done when the last of
them is done.

In the table below, A is the access phase of the accepted write. A request is done
in cycle D. From D + 1, ``STATUS.RECOVERY_BUSY`` is low and the done bit of
``IRQ_STATUS`` is set, so software that reads ``RECOVERY_BUSY`` low also finds the
bit set. For a link reset, a builder reset and a run clear, the recovery controller
raises busy cause *recovery* from A + 1 to D, and the cause reaches ``busy`` and
``STATUS.BUSY_CAUSES`` through the busy register like every other cause. During a run
clear the busy register is in the control path, which is held in reset from A + 3 to
A + 5, so ``STATUS.BUSY_CAUSES`` reads only *forced* (``0x08``) from A + 3 to A + 6 and
``DT_RECOVERY`` does not count those cycles. ``busy`` stays high.

.. list-table::
   :header-rows: 1

   * - request
     - action from A + 1
     - D
     - done bit
   * - ``LINK_RESET``
     - the links of the mask start their reset, and their bits of
       ``STATUS.LINK_RESET_ACTIVE`` are high from A + 2
     - the first cycle in which no bit of ``STATUS.LINK_RESET_ACTIVE`` is high
     - ``LINK_RESET_DONE``
   * - ``CMD.BUILDER_RESET``
     - the builder reset starts, ``STATUS.BUILDER_RESET_ACTIVE`` is high from A + 2
       for at least two cycles
     - the first cycle in which ``STATUS.BUILDER_RESET_ACTIVE`` is low, A + 4 at the
       earliest
     - ``BUILDER_RESET_DONE``
   * - ``CMD.RUN_CLEAR``
     - see below, ``STATUS.RUN_CLEAR_ACTIVE`` is high from A + 1 to D
     - the first cycle in which ``STATUS.FILL_DONE`` is high again
     - ``RUN_CLEAR_DONE``
   * - ``CMD.HALT_CLEAR``
     - ``STATUS.HALTED``, busy cause *halt* and ``busy`` fall in A + 2, unless a
       halting entry made in A + 1 keeps the run halted
     - A + 1
     - none

Run clear steps
~~~~~~~~~~~~~~~

A run clear starts the run over without a reset of the configuration, in the manner
of the clear for run-over-error in the thesis Multi-Event Buffering and Local Event
Building for the ALICE TRD, 5.7.3. Every unit that holds events is reinitialized,
while the register file, the readout interface and the trigger log keep running.
The steps are:

#. A + 2: the fragment being read out, if any, is cut as described under Cut
   fragments, and the readout stream behaves as described there under Run clear.
   The run clear does not wait for the abort trailer.
#. A + 3 to A + 5: the link receivers, pattern injector, page allocator, memory
   arbiter, descriptor store, trigger receiver, control path and builder are held in
   reset. Every event in flight is dropped with its pages, sections and queued lines,
   and a halt is cleared.
#. A + 6: these units leave reset and the free list is filled and the spares are
   taken as after reset. ``STATUS.FILL_DONE`` is low until the fill is done.
#. D, the first cycle in which ``STATUS.FILL_DONE`` is high again: every counter is
   cleared as by ``CMD.COUNTER_CLEAR``, so from D + 1 every counter reads zero, and
   then counts again.

The fill after a run clear takes 514 cycles from A + 6, as after reset, so D is
exactly A + 520, whatever the readout stream does. Trigger messages and link words
presented from A + 2 to D - 1 are ignored, and those presented in D are taken. A
message presented in A + 1 may be taken or ignored, and an event that it starts is
dropped with the others. The counts of words presented in A + 1, and of the closes
they make, may be lost before the counters are cleared at D. The first L0 after a run
clear is never an EVT_SEQUENCE violation. ``busy`` is high from A + 2 and stays high
at least until D + 1.

Configuration registers, ``IRQ_STATUS`` and ``IRQ_ENABLE``, the entries of the
trigger log, the snapshot registers and the pattern RAMs are kept. A pattern
window access is held (``PREADY`` low) while ``STATUS.RUN_CLEAR_ACTIVE`` is set and
is served after the run clear, as given under Register access. An access that
follows the run clear write back to back has its first access cycle in A + 2 and the
longest wait, with ``PREADY`` low for 521 cycles and high in A + 523. No access
waits longer.

FSM snapshots
-------------

Every control FSM of the block drives a 4-bit state (a slot of the control path 3
bits). The register file captures all of them together, in one cycle, into the 144
bits of ``SNAPSHOT[0]`` to ``SNAPSHOT[4]``. ``SNAPSHOT[k]`` holds snapshot bits
``32k+31`` to ``32k``, and bits 159 to 144 read zero.

.. list-table::
   :header-rows: 1

   * - field
     - snapshot bits
     - FSM
   * - link n (n = 0 to 11)
     - ``4n+3 : 4n``
     - link receiver n
   * - inject n (n = 0 to 11)
     - ``48+4n+3 : 48+4n``
     - pattern injector lane n
   * - slot s (s = 0 to 7)
     - ``96+3s+2 : 96+3s``
     - slot s of the control path
   * - fetch
     - ``123 : 120``
     - builder event fetch
   * - lines
     - ``127 : 124``
     - builder line fetch
   * - pack
     - ``131 : 128``
     - builder packer
   * - rdo
     - ``135 : 132``
     - readout interface
   * - recovery
     - ``139 : 136``
     - recovery controller
   * - alloc
     - ``143 : 140``
     - page allocator

A snapshot is taken in two cases:

* A write of ``CMD.SNAPSHOT`` captures the states of its access phase cycle. It is
  ignored, without an error, while ``SNAP_STATUS.FROZEN`` is set.
* In the first cycle in which ``STATUS.HALTED`` is high, the states of that cycle are
  captured and ``SNAP_STATUS.FROZEN`` is set from the next cycle. ``FROZEN`` clears in
  the cycle after ``STATUS.HALTED`` falls, after a halt clear or a run clear.

``SNAP_STATUS.VALID`` is set from the cycle after the first capture. Only ``rst_n``
clears the snapshot registers and ``VALID``.

Most fields follow the internal pipeline, and their value in a given cycle is not
specified. These values are fixed:

* At idle (every slot free, the stream idle, no request running, the fill done) every
  field reads 0 except alloc, which reads 2 (READY).
* While a fragment is held on the stream by ``rdo_ready`` low, with its next word to
  be sent inside the payload of a link and at least 64 words before that link's END
  word, and no discard is queued, the fields read as follows once the stream has been
  held for 64 cycles: fetch 0 (IDLE, also while it holds the next readout), lines 2
  (READ) in bits 1:0, pack 2 (SECTION) in bits 2:0 with bit 3 clear, rdo 1 (OPEN) in
  bits 2:0 with bit 3 clear, recovery 0 and alloc 2.
* The slot fields hold one slot in READOUT for that fragment, and every other slot
  in the state of its event.

The encodings of the states follow.

.. list-table:: Link receiver
   :header-rows: 1

   * - state
     - name
     - meaning
   * - 0
     - OUT
     - between sections, waiting for a HEADER, or discarding stray words
   * - 1
     - HEADER1
     - HEADER taken, waiting for event counter bits 15:0
   * - 2
     - HEADER2
     - waiting for the bunch word
   * - 3
     - BODY
     - section open, taking payload (also while consuming after the cap or a reject)
   * - 4
     - END2
     - section open, first END taken
   * - 6
     - RESET
     - link reset, writing out lines and closes
   * - 11
     - CHECK_BODY
     - header check waiting, payload words held
   * - 12
     - CHECK_END2
     - header check waiting, first END taken
   * - 13
     - CHECK_OWED
     - header check waiting, END pair taken

.. list-table:: Recovery controller
   :header-rows: 1

   * - state
     - name
     - meaning
   * - 0
     - IDLE
     - no request running (a halt clear is done without leaving IDLE)
   * - 1
     - LINK_RESET
     - waiting for the links of the request to leave reset
   * - 2
     - BUILDER_RESET
     - waiting for the builder reset to finish
   * - 3
     - RUN_CLEAR
     - readout aborted, holding the core units in reset
   * - 4
     - RUN_RELEASE
     - waiting for the core units to leave reset
   * - 5
     - RUN_FILL
     - waiting for the free-list fill

.. list-table:: Control path slot
   :header-rows: 1

   * - state
     - name
     - meaning
   * - 0
     - FREE
     - no event, or an ended event whose timeout entry still waits
   * - 1
     - WAIT_L1
     - L0 taken, waiting for the L1 decision
   * - 2
     - ACQUIRE
     - L1-accepted, in the event queue, links collecting its sections
   * - 3
     - STORED
     - every link closed its section, waiting for its turn and its L2 decision
   * - 4
     - READOUT
     - readout command taken by the builder, waiting for the acknowledge
   * - 5
     - DISCARD
     - discard command taken by the builder, waiting for the acknowledge

.. list-table:: Pattern injector lane
   :header-rows: 1

   * - state
     - name
     - meaning
   * - 0
     - OUT
     - between sections, ``link_in`` is passed through unless ``SELF_TEST`` is set
   * - 1
     - HEADER
     - sending the HEADER word
   * - 2
     - EVENT
     - sending event counter bits 15:0
   * - 3
     - BUNCH
     - sending the bunch word
   * - 4
     - PAYLOAD
     - sending a payload word, or an IDLE word while the pattern RAM is taken
   * - 5
     - GAP
     - sending the IDLE words that follow a payload word
   * - 6
     - END1
     - sending the first END word
   * - 7
     - END2
     - sending the second END word

.. list-table:: Builder event fetch
   :header-rows: 1

   * - state
     - name
     - meaning
   * - 0
     - IDLE
     - waiting for a command, between the steps of preparing the next readout, or
       holding the prepared readout until it starts, and once it has started, until
       the packer has sent H7 or the stream has been held for three cycles
   * - 1
     - PREFETCH
     - asking for the trigger record of the next readout, after its close records
       and close lines have been read, or again for the readout in progress when its
       header still needs the record
   * - 2
     - PREFETCH_WAIT
     - waiting for the trigger record
   * - 3
     - LOAD
     - reading the close records of the next three links of the next readout
   * - 4
     - WALK_READ
     - discard, asking for the close records of the next three links
   * - 5
     - WALK_WAIT
     - discard, waiting for those records
   * - 6
     - WALK
     - discard, reading the close line of each section with data and returning its
       pages
   * - 7
     - WALK_ACK
     - discard, waiting to acknowledge

The line fetch, packer and readout interface fields carry a state in bits 1:0 or 2:0
and flags in the bits above it.

.. list-table:: Builder line fetch
   :header-rows: 1

   * - bits
     - value
     - meaning
   * - 1:0
     - 0 IDLE
     - no readout
   * - 1:0
     - 1 SELECT
     - between two links of the readout
   * - 1:0
     - 2 READ
     - reading the lines of a link
   * - 1:0
     - 3 FLUSH
     - builder reset, returning the rest of a chain without reading it
   * - 2
     - 1
     - a next-pointer read is outstanding
   * - 3
     - 1
     - a page return waits at the allocator

.. list-table:: Builder packer
   :header-rows: 1

   * - bits
     - value
     - meaning
   * - 2:0
     - 0 IDLE
     - between fragments
   * - 2:0
     - 1 HEADER
     - header words
   * - 2:0
     - 2 SECTION
     - payload and END words of a link
   * - 2:0
     - 3 CRC
     - the CRC word after the END word of a link
   * - 2:0
     - 4 EOF
     - handing the end of the fragment to the readout interface
   * - 3
     - 1
     - the acknowledge waits for the line fetch to return the last pages

.. list-table:: Readout interface
   :header-rows: 1

   * - bits
     - value
     - meaning
   * - 2:0
     - 0 IDLE
     - between fragments
   * - 2:0
     - 1 OPEN
     - passing the words of a fragment
   * - 2:0
     - 2 ABORT
     - T0 of an abort trailer is next to be queued
   * - 2:0
     - 3 MASK
     - T1 is next to be queued
   * - 2:0
     - 4 CRC
     - T2 is next to be queued
   * - 3
     - 1
     - a first word is held at the head of the stream by ``pause``

.. list-table:: Page allocator
   :header-rows: 1

   * - state
     - name
     - meaning
   * - 0
     - FILL
     - writing every page into the free list after ``rst_n`` or a run clear
   * - 1
     - SPARES
     - free list written, initial spare pages still being granted
   * - 2
     - READY
     - fill done (``STATUS.FILL_DONE``)

Pattern injector
----------------

Every link has a pattern injector lane in front of its receiver, with its own pattern
RAM of 256 words of 16 bits. While ``INJ_CTRL[n].SELF_TEST`` is clear, the lane
passes ``link_in[n]`` to the receiver unchanged and in the same cycle, because the
receiver registers its input. While it is set, the lane ignores ``link_in[n]`` and
plays the front end of link n from the pattern RAM, in the manner of the pattern
injection of The Level 0 Trigger Decision Unit for the LHCb experiment, III. The
played words take the same path as link data, through the receiver, event memory
and builder, and end up in the fragments.

.. list-table:: INJ_CTRL[n]
   :header-rows: 1

   * - bits
     - name
     - meaning
   * - 0
     - SELF_TEST
     - play the front end of link n
   * - 1
     - DROP_END
     - leave out the END pair
   * - 2
     - BAD_HEADER
     - send a header that never matches
   * - 3
     - CODE_ERR
     - set ``code_err`` on the first payload word
   * - 7:4
     - IDLE
     - IDLE words sent after every payload word
   * - 19:8
     - LENGTH
     - payload words of a section

Played sections
~~~~~~~~~~~~~~~

The lane plays one section for every event that the link is expected to send. It
starts a section when the link's expected event has the link in its mask, its link
deadline has not passed, the lane has not yet played it and the receiver holds its
copy of the event or loads it in that cycle, which it can do from the cycle in which
it takes the event. The copy arrives within the bounds of Header check, so a played
section is never given up for a missing copy. An event that is
already L2-rejected is still played, as a front end would send it, and the receiver
consumes it as described under Reject. The lane plays one event at a time and starts the next
one only after the receiver has closed the previous one and moved on to its next
expected event. Between sections the lane drives ``valid`` low.

The HEADER of an event that is already waiting, with its copy in the receiver, is
sent in the second cycle after the receiver has closed the event before it. After a
section that closes on its END pair, this is the third cycle after the second END
word, with two cycles without a word in between.

A section is sent one word a cycle:

#. the HEADER ``{4'h1, 4'h0, event counter[23:16]}``;
#. event counter bits 15:0;
#. ``{4'h0, e}``, with ``e`` the aligned bunch counter of the event (see Expected
   event);
#. LENGTH payload words, word k being ``PATTERN[n][k mod 256]``, each followed by
   IDLE IDLE words (``16'h0000`` with ``ctrl`` set);
#. two END words ``16'h2000``.

The fields of ``INJ_CTRL[n]`` are sampled in the cycle before the lane sends the
HEADER and hold for the whole section. Setting ``SELF_TEST`` replaces ``link_in[n]``
at once, and a section in progress on the link input is cut off. Clearing it during
a played section takes effect after the last word of the section. When ``SELF_TEST``
is set, the lane plays the expected event of that time, even if the link input has
already sent part of it.

The faults change a section as follows. A LENGTH beyond ``LINK_CAP[n]`` is truncated
by the receiver as usual.

.. list-table::
   :header-rows: 1

   * - fault
     - words sent
     - result at the receiver
   * - DROP_END
     - no END word
     - the section stays open and closes at the link deadline with flag TIMEOUT
   * - BAD_HEADER
     - bits 11:8 of the HEADER and bits 15:12 of the bunch word set to ``4'hF``
     - the header is stray, the section counts ``LENGTH + 3`` stray words
       (``LENGTH + 1`` with DROP_END), and the event closes at the link deadline
       with flag MISSING
   * - CODE_ERR
     - ``code_err`` on payload word 0
     - flag CODE_ERR and one code-error word, if LENGTH is at least 1

If the link deadline of the event passes while its section is sent, the lane still
sends the rest of the section, and the receiver counts those words as stray. If this
happens before the bunch word is sent, the bunch word gets bits 15:12 set, so the
header cannot be taken for the next event. The next section starts no earlier than
the cycle after the last word of this one, so two played sections never overlap, and
the receiver's closes of the events between them follow the rules for a dead link.

An L2 reject, or an L2 timeout, of the event being played changes nothing in the
lane. It sends the whole section as a front end would, the receiver stores nothing
after the reject and closes the section on its END pair (see Reject), and the event
is discarded without a fragment. With DROP_END the rejected section closes at its
link deadline instead.

A link reset does not pause the lane of that link, so a section that the lane sends
while its link is in reset is discarded like any word at the link.

Pattern RAM
~~~~~~~~~~~

``PATTERN[n][i]`` reads and writes word i of the pattern RAM of link n in bits 15:0.
Bits 31:16 read zero and are ignored on a write. The RAMs are neither cleared by
reset nor by a run clear, and a word reads an undefined value until it is written.

The injector takes a window access in the cycle in which the register file presents
it and answers in the next cycle. It takes none while it is in reset and in the
first cycle after it. The access takes the pattern RAM for that one cycle, whatever
the lane is doing. A lane reads payload word k in the cycle before it sends it. If an
access takes the RAM in that cycle, the lane sends one IDLE word in place of word k
and word k follows. A played section therefore stays a valid
section, with one more IDLE word for each access that met a payload read. A write to
the pattern during a section changes the payload words read after it, so patterns
should be written while ``SELF_TEST`` is clear.

After a reset or a run clear every lane is between sections.

Trigger-message log
-------------------

The trigger log is a ring of 256 rows of 64 bits, in the manner of the trigger trace
of the thesis Multi-Event Buffering and Local Event Building for the ALICE TRD,
6.3.2. The entries are made as described under Log entries, one for every trigger
message that the block processes and one for every timeout report. The log keeps
running through a run clear and is reset by ``rst_n`` only.

.. list-table:: Log row
   :header-rows: 1

   * - bits
     - field
   * - 3:0
     - violation code, 0 if none
   * - 6:4
     - message kind, 0 for a timeout report
   * - 30:7
     - event counter
   * - 42:31
     - bunch counter
   * - 63:43
     - time stamp (see Log entries)

Writing
~~~~~~~

The log takes each entry in the cycle after the one in which it is made, so the entry
of a message presented in cycle *n* arrives at the log in cycle *n+2*. The log also
takes ``STATUS.HALTED`` and the counter clear (``CMD.COUNTER_CLEAR`` and the one at the
end of a run clear) one cycle late, so that every entry meets them as in the cycle in
which it was made. Below, "the cycle of an entry" at the log is the cycle in which it
arrives, and "the cycle of the clear" is the cycle after the one in which the clear is
given. Window accesses are not delayed. A change that an arriving entry or a clear
makes to ``LOG_STATUS``, ``LOG_DROPS`` or the first-violation registers is seen from
the cycle after its cycle at the log, and ``IRQ_STATUS.LOG_OVERFLOW`` is set from the
second cycle after it.

Entries are written in the order they arrive, each at row ``WRITE_PTR``, which then
advances modulo 256. ``WRAP_COUNT`` counts its wraps from 255 to 0, modulo 2^16, so
``256 * WRAP_COUNT + WRITE_PTR`` is the number of entries written since reset. Both
start at 0, and rows not yet written read an undefined value. ``CMD.COUNTER_CLEAR``
and a run clear leave the rows, ``WRITE_PTR`` and ``WRAP_COUNT`` unchanged.

The ring is a single-port RAM that is shared by the entry writes and the
``LOG_ROW_LO`` reads. A read always gets the RAM, and entries wait in a write queue
of two entries. In every cycle:

* if no ``LOG_ROW_LO`` read takes the RAM, one entry is written, the oldest queued
  one or else the one arriving in that cycle;
* an arriving entry that is not written is queued, unless the RAM is read in that
  cycle while two entries are queued, in which case it is dropped.

With an entry in every cycle the queue does not drain, so every read after the
second one drops one entry until the traffic pauses. Because the register file
forwards at most one access every two cycles, a queued entry is written within four
cycles.

The log is frozen while the run is halted, from the second cycle after the one in
which ``STATUS.HALTED`` rises (the second cycle after the halting entry arrives) to the
cycle after the last cycle of the halt. The entry whose violation halts the run, and an
entry made in the cycle after it, are still written. An entry that arrives while the log is frozen is not written, and queued
entries are still written. ``LOG_STATUS.FROZEN`` shows the freeze.

``LOG_DROPS`` counts every entry that is not written, frozen out or dropped. An entry
dropped because the queue is full also sets ``LOG_STATUS.OVERFLOW`` and
``IRQ_STATUS.LOG_OVERFLOW``. Entries frozen out set neither.

Reading
~~~~~~~

A read of ``LOG_ROW_LO[r]`` returns bits 31:0 of row r and latches bits 63:32 of the
same row, which every ``LOG_ROW_HI`` read then returns, whatever its r. A row read low
word first is therefore never torn by a write. The read sees every entry written
before its cycle. ``LOG_ROW_HI`` reads zero before the first ``LOG_ROW_LO`` read.

The log takes a window access in the cycle in which the register file presents it
and answers in the next cycle, also while entries arrive in every cycle. A read of
``LOG_STATUS``, ``LOG_DROPS`` or a first-violation register returns what the log
holds in the cycle of the answer. A read of a word of the log window that is not
listed is answered with ``PSLVERR`` and reads zero.

First violation
~~~~~~~~~~~~~~~

The first entry with a non-zero code is kept whole in registers, whether or not it
reaches the ring, together with the orbit counter, class mask and cluster of its
message. For a timeout report these three read zero.

.. list-table::
   :header-rows: 1

   * - register
     - contents
   * - ``FV_INFO``
     - [3:0] code, [6:4] kind, [11:8] cluster, [31] VALID (a violation is kept)
   * - ``FV_EVT``, ``FV_BC``, ``FV_ORBIT``
     - [23:0] event counter, [11:0] bunch counter, orbit counter
   * - ``FV_CLASS[0]`` to ``FV_CLASS[3]``
     - class mask bits 31:0, 63:32, 95:64, and 99:96 in [3:0]
   * - ``FV_STAMP``
     - [20:0] time stamp

A later violation is kept only after a clear. ``CMD.COUNTER_CLEAR`` and the counter
clear at the end of a run clear empty the first-violation registers and clear
``LOG_DROPS`` and ``LOG_STATUS.OVERFLOW``. An entry in the cycle of the clear is
not counted in ``LOG_DROPS``, does not set ``OVERFLOW`` and is not kept as first
violation. If it is dropped with the queue full, it still raises
``IRQ_STATUS.LOG_OVERFLOW``.

Registers
---------

All registers are 32 bits wide at byte addresses on the APB port.

Register access
~~~~~~~~~~~~~~~

The register file registers the address and write data of a transfer in its setup
phase S and decodes them there, so the access phase works from flops. A1 is the first
cycle of the access phase. The timing of a transfer outside the two RAM windows is
given in the table below. It holds from the first cycle after reset.

.. list-table::
   :header-rows: 1

   * - transfer
     - ``PREADY``
     - data and ``PSLVERR``
     - effect
   * - read
     - low in A1, high in A2 (one wait state)
     - ``PRDATA`` is the value the register holds in cycle A1, so it includes every
       update made up to the end of S and none made in A1
     - none
   * - write
     - high in A1 (no wait state)
     - ``PSLVERR`` in A1
     - see below

A write accepted in A1 takes effect as follows.

* A configuration register, ``IRQ_ENABLE`` and the W1C clear of ``IRQ_STATUS`` are
  written at the end of A1 and read the new value from A1 + 1.
* ``CMD.SNAPSHOT`` captures the FSM states of cycle A1.
* The recovery requests of ``CMD`` and ``LINK_RESET`` act from A1 + 1. A1 is the
  cycle A of the Recovery section.
* ``CMD.COUNTER_CLEAR`` is registered once more before it reaches the counters and
  the trigger log, so the clear acts in cycle A1 + 1. Every counter reads zero from
  A1 + 2. An increment in A1 + 1 is lost and one in A1 is cleared.

A read that follows a write back to back has its A1 two cycles after the A1 of the
write, so it sees every effect above, counters cleared included.

``PRDATA``, ``PREADY`` and ``PSLVERR`` are driven from flops. ``PSLVERR`` is low
outside the last cycle of a transfer.

A transfer whose setup phase falls before the first cycle after reset cannot be
decoded there. Its first access cycle after reset then takes the place of S, with
``PREADY`` low, and the transfer goes on from the next cycle as in the table.

The log window and the pattern window are forwarded to the trigger log and the
pattern injector in A1, and ``PREADY`` is high in A3 (two wait states) with the
answer of the unit, for a read and a write. A pattern window access that finds
``STATUS.RUN_CLEAR_ACTIVE`` set is held until the first access cycle in which it is
clear, is forwarded in that cycle and has ``PREADY`` high two cycles later. A window
access that the register file refuses itself (see below) has the timing of a
register access. Apart from a transfer whose setup phase falls in reset, the window
accesses are the only ones with more than one wait state.

``PSLVERR`` is set, and a write has no effect, for an address that is not listed, a
write with ``PSTRB`` other than ``4'b1111``, a write to a read-only register, a
write to a locked register while it is locked, a refused ``LINK_CAP`` value, and a
refused recovery request (see Recovery). ``PPROT`` is ignored. Reads of unused
bits return zero.

*Locked* registers can be written only while ``CTRL.RUN_EN`` is clear and
``STATUS.RUN_IDLE`` is set (every slot free and no claim outstanding), because the
claims of events in flight were computed from them. The lock of a write is judged in
its setup phase S, like the rest of its ``PSLVERR``. The write is refused if
``CTRL.RUN_EN`` is set in S or in S - 1, or if ``STATUS.RUN_IDLE`` is clear in S.
``CTRL.RUN_EN`` of S - 1 counts because an L0 presented in that cycle is taken in S
and clears ``STATUS.RUN_IDLE`` only in A1. A recovery request is refused by
``STATUS.RECOVERY_BUSY`` as it is in A1 (see Recovery).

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
     - block identifier, ASCII ``TEVB``
   * - 0x004
     - VERSION
     - RO
     - 0x0001_0000
     - major [31:16], minor [15:0], version 1.0
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] RUN_EN, [1] FORCE_BUSY
   * - 0x00C
     - CMD
     - WO
     - 0
     - [0] HALT_CLEAR, [1] BUILDER_RESET, [2] COUNTER_CLEAR, [3] RUN_CLEAR,
       [4] SNAPSHOT (write 1 to act)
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
     - 0x006C_0001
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
       [9] BUILDER_IDLE, [10] BUILDER_RESET_ACTIVE, [11] RUN_CLEAR_ACTIVE,
       [12] RECOVERY_BUSY, [27:16] LINK_RESET_ACTIVE
   * - 0x044
     - SLOTS
     - RO
     - 0
     - [3:0] free slots
   * - 0x048
     - PAGES
     - RO
     - 0
     - [9:0] free pages, [31:16] available pages (two's complement), both 464 at
       idle after the fill
   * - 0x04C
     - IRQ_STATUS
     - W1C
     - 0
     - [0] VIOLATION, [1] LINK_ERROR, [2] HALT, [3] BUILDER_RESET_DONE,
       [4] LINK_RESET_DONE, [5] RUN_CLEAR_DONE, [6] LOG_OVERFLOW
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
     - L0 messages that pass the BAD_TYPE and CLUSTER checks, received while ``busy``
       was high
   * - 0x080
     - ACQ_LAST
     - RO
     - 0
     - [15:0] cycles of the event last handed to the builder, from the second cycle
       after its L1A is presented to the arrival of the record of its last section
       close, which is at most 48 cycles after that close, stopping at 0xFFFF
   * - 0x084
     - ACQ_MAX
     - RO
     - 0
     - largest ACQ_LAST
   * - 0x088
     - RDO_LAST
     - RO
     - 0
     - [15:0] cycles from builder command to acknowledge of the last readout, stopping at
       0xFFFF
   * - 0x08C
     - RDO_MAX
     - RO
     - 0
     - largest RDO_LAST
   * - 0x090
     - EVENTS_READ
     - RO
     - 0
     - events read out, a fragment cut by a builder reset included
   * - 0x094
     - EVENTS_DISCARDED
     - RO
     - 0
     - events discarded
   * - 0x0A0 + 4k
     - SNAPSHOT[k]
     - RO
     - 0
     - snapshot bits ``32k+31 : 32k``, k = 0 to 4, see FSM snapshots
   * - 0x0B4
     - SNAP_STATUS
     - RO
     - 0
     - [0] VALID (a snapshot was captured), [1] FROZEN (by a halt)
   * - 0x100 + 4c
     - VIOL_COUNT[c]
     - RO
     - 0
     - violations of code c (0 to 15), 16 bits, saturating; codes 0, 14 and 15 read zero
   * - 0x200 + 4n
     - LINK_CAP[n]
     - locked
     - 1024
     - [11:0] cap of link n in 16-bit words; a write whose whole 32-bit value is
       outside 1 to 2048 is refused
   * - 0x240 + 4n
     - BC_OFFSET[n]
     - locked
     - 0
     - [11:0] bunch offset of link n
   * - 0x280 + 4n
     - INJ_CTRL[n]
     - RW
     - 0
     - pattern injector of link n: [0] SELF_TEST, [1] DROP_END, [2] BAD_HEADER,
       [3] CODE_ERR, [7:4] IDLE, [19:8] LENGTH
   * - 0x300 + 32n + 4k
     - LINK_ERR[n][k]
     - RO
     - 0
     - link n counter k, 16 bits, saturating: 0 sections (every close of an event in
       the link's mask, with or without a section), 1 truncated, 2 timeout,
       3 missing, 4 no END, 5 header bunch mismatch, 6 stray words, 7 code-error words
   * - 0x2000 + 8r
     - LOG_ROW_LO[r]
     - RO
     - none
     - bits 31:0 of log row r (0 to 255); the read latches all 64 bits of row r
   * - 0x2004 + 8r
     - LOG_ROW_HI[r]
     - RO
     - 0
     - bits 63:32 of the row latched by the last ``LOG_ROW_LO`` read
   * - 0x2800
     - LOG_STATUS
     - RO
     - 0
     - [7:0] WRITE_PTR, [23:8] WRAP_COUNT, [24] OVERFLOW, [25] FROZEN
   * - 0x2804
     - LOG_DROPS
     - RO
     - 0
     - entries not written (write FIFO full, or log frozen)
   * - 0x2810
     - FV_INFO
     - RO
     - 0
     - first violation: [3:0] CODE, [6:4] KIND, [11:8] CLUSTER, [31] VALID
   * - 0x2814, 0x2818, 0x281C
     - FV_EVT, FV_BC, FV_ORBIT
     - RO
     - 0
     - event, bunch and orbit counters of the first violation
   * - 0x2820 + 4k
     - FV_CLASS[k]
     - RO
     - 0
     - class mask of the first violation, bits ``32k+31 : 32k``, k = 0 to 3
   * - 0x2830
     - FV_STAMP
     - RO
     - 0
     - [20:0] time stamp of the first violation
   * - 0x4000 + 0x400n + 4i
     - PATTERN[n][i]
     - RW
     - none
     - [15:0] word i (0 to 255) of the pattern RAM of link n

Reads of write-only registers return zero without an error. The command bits of
``CMD`` and ``LINK_RESET`` act in the cycle after the access phase of their write.
``IRQ_STATUS.HALT`` is set in the cycle in which ``STATUS.HALTED`` rises, and
``BUILDER_RESET_DONE``, ``LINK_RESET_DONE`` and ``RUN_CLEAR_DONE`` when the
corresponding request is done (see Recovery). ``IRQ_STATUS.VIOLATION`` is set by
every violation counted in ``VIOL_COUNT``, ``LINK_ERROR`` by any link counter other
than *sections*, and ``LOG_OVERFLOW`` whenever the trigger log drops an entry with
its write queue full. ``irq`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is
set. The 32-bit counters wrap, and every counter, ACQ and RDO figures included, is
cleared by ``CMD.COUNTER_CLEAR`` and at the end of a run clear. The dead-time counters count in every cycle, also while the
run is stopped. A counter that is incremented in the cycle of a clear reads zero
after it. A stored code-error word presented at a link port in cycle *n* is counted
in cycle *n + 2*, and so is a stray word while no stray counts are owed (see Stray
words). So a ``CMD.COUNTER_CLEAR`` write with its access phase in A1 clears the count
of a word presented in A1 - 1 and keeps that of a word presented in A1, and a run
clear keeps the count of a word presented in its cycle D. The TRUNCATED and
bunch-mismatch counts of a section are made between the cycle in which the flag
becomes known and the close of the section. A trigger message presented in cycle *n*
makes its violation counts in cycle *n + 1* and its ``L0_WHILE_BUSY`` count in cycle
*n + 2*, so ``CMD.COUNTER_CLEAR`` clears the violation counts of a message presented
in A1 and the ``L0_WHILE_BUSY`` count of an L0 presented in A1 - 1.
In every cycle ``DT_TOTAL`` adds one if ``busy`` is high at the port in that cycle,
and each cause counter adds one if its bit of ``STATUS.BUSY_CAUSES`` is high in that
cycle, so a read returns the cycles up to the end of its setup phase S.

The log window (0x2000 to 0x2FFF) and the pattern window (0x4000 to 0x6FFF) are
served by the trigger log and the pattern injector, with the timing given under
Register access. ``PREADY`` is high in the cycle after the unit answers, with the
read data, and with ``PSLVERR`` if the unit refused the access. Both units answer in
the cycle after they take an access (see Pattern RAM and Trigger-message log). The register file itself refuses, without forwarding, a misaligned
address, a write with ``PSTRB`` other than ``4'b1111`` and every write to the log
window. ``INJ_CTRL`` is not locked.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - a halting entry made in cycle A + 1 of a ``CMD.HALT_CLEAR`` write
     - the run stays halted
   * - an APB W1C of an ``IRQ_STATUS`` bit and a new event for that bit counted in the
       access cycle A1 of the W1C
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
   * - a write carrying a recovery request in the cycle D in which the running request
       is done
     - the write is refused with ``PSLVERR``, because ``RECOVERY_BUSY`` is still set
   * - ``CMD.COUNTER_CLEAR`` together with a recovery request in one write
     - both act, or both are refused
   * - ``CMD.SNAPSHOT`` in the first cycle in which ``STATUS.HALTED`` is high
     - one capture of that cycle, and the snapshot freezes
   * - a counter increment in the cycle in which a run clear clears the counters
     - the counter reads zero after it
   * - an access to the pattern window during a run clear
     - ``PREADY`` stays low until the run clear is done
