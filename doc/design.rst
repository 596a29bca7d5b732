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
       4-deep line FIFO, spare pages, chain writes, close queue
       (``tev_link_parse``, ``tev_link_store``)
   * - ``tev_ctrl``
     - control path: ``tev_trig_rx`` (sequence checker and violations),
       ``tev_mec`` (slots, ordered event queue, per-link expected event, builder
       commands) and ``tev_busy`` (claims, reserves, busy)
   * - ``tev_page_alloc``
     - next table, free-page FIFO, prefetch queue, one grant and one free a cycle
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

Read data returns four cycles after the read is granted: pin flops, macro, a capture
flop per bank and an output register.

Pages
-----

The free list is a FIFO of page numbers in a one-read one-write macro, filled with
every page after reset. A four-deep prefetch queue runs ahead of it, so the allocator
grants one page a cycle, round robin over the links that hold fewer than two spare
pages. The next table is a single-port macro shared by the links' chain writes and
the builder's next reads through one round-robin arbiter.

A section starts in a spare page, and the link asks for a new spare at once. Two
spares give the refill a page-fill time to arrive even when a section ends just past a
page crossing and the next one follows at once. The claim of a page is charged when
the refill is granted. Charging it when the section starts to fill the page would
count a page still owed to a link as available, which the page-ownership model shows
can take the reserve below zero.

Link receiver
-------------

``tev_link_parse`` classifies words, checks headers against the expected event from
``tev_mec`` and keeps the section state, flags and CRC. Closed sections wait in a
queue of eight entries for the descriptor store. Eight cannot overflow, because every
entry is a distinct slot that ``tev_mec`` frees only after every link's descriptor is
written. ``tev_link_store`` packs four words into a line, holds the line FIFO, the
current page and the two spares, writes the chain entry at every page crossing, and
releases a close only after the section's last line and chain write were accepted.

The bunch check is done as ``header bc - offset``, plus ``ORBIT_LEN`` on a borrow,
compared with the trigger bunch counter. This is the same rule as the forward one of
the specification for every trigger bunch counter below ``ORBIT_LEN`` and needs one
subtractor.

Descriptor store
----------------

Link ``l`` of slot ``s`` is kept in macro ``l mod 3`` at row ``4s + l/3``, and row ``k``
of the trigger record of slot ``s`` in macro ``k`` at row ``32 + s``. Up to three
closes are written a cycle. The priority at each macro is the trigger-record write,
then a read that has waited four cycles, then link closes, then a new read. Reads are
refused in the cycle after a read, so the response is taken straight from the held
DOUT of the macros without 192 capture flops.
