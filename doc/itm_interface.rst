==================================
Lipsia-ITM Interface Specification
==================================

1. Design
=========

Lipsia-ITM is the ingress traffic manager of one line card. It takes packets
from the network processor at 100 Gb/s, admits or drops each packet whole,
packs the packets of each virtual output queue (VOQ) into 256-byte fabric
cells, keeps every cell in external DRAM through an AXI4 master port, and
announces each stored cell to the scheduler with an arrival record. When a
grant word arrives it fetches the granted cell from DRAM and sends it to the
crossbar in the slot that the scheduler expects. It is the line card of the
Lipsia-SCH interface specification (section 5) in RTL and works with any
scheduler that keeps that link protocol.

A card has one VOQ per output and class, 256 in the shipped builds. Cells are
held in DRAM only. On-chip storage holds the open cell of each VOQ, the cells
on their way to and from DRAM, the page links and the per-VOQ counts.

The two shipped builds and the two test configurations of the same RTL are
listed in the following table.

==========  =======  ======  ========  ======  ==========  ==================
Build       Outputs  Grants  AXI data  Pages   Head cache  Egress report
==========  =======  ======  ========  ======  ==========  ==================
ITM-IQ      64       1       512       16,384  128         XOFF
ITM-CIOQ2   64       2       1,024     16,384  128         Credits
itm_iq8     8        1       512       64      64          XOFF (test only)
itm_cioq8   8        2       1,024     64      64          Credits (test only)
==========  =======  ======  ========  ======  ==========  ==================

Throughout this document *V* is the number of VOQs (outputs x 4), *G* the
number of grants per grant word, *D* the grant delay in slots and *s* or *t*
a slot number of the card's own slot timer.

The block is divided into the units of the following table. Each is one
module with the prefix ``lps_itm_``.

==========  ==================================================================
Unit        Function
==========  ==================================================================
rx          Packet input, metadata checks, cell and page claims, drop counts
pack        Open cells, byte packing with segment headers, closes, flush
            sweep, close-rate bucket, cell header
qm          Admission, per-VOQ counts, page allocator with link RAM and free
            list, DRAM locations, arrival record queue
dram        AXI4 master, write buffer, read bursts, response errors
link        Grant word checks, lock, grant delay line, ingress word
fetch       Pending grants, reads on grant receipt, head cache, departure
            decisions
tx          Header checks, cell and null cell output, cell and page release
csr         APB4 registers in their own clock domain, counters, interrupt
==========  ==================================================================

2. Ports
========

2.1 Top-level ports
-------------------

The top level ``lps_itm_top`` takes the configuration struct ``CFG`` and the
AXI data channel types. The wrappers ``lps_itm_iq_top`` and
``lps_itm_cioq2_top`` fix them for the two builds. Their ports are listed in
the following table. *W* is the AXI data width.

==============  =====  =======================  =================================================
Port            Dir    Width                    Description
==============  =====  =======================  =================================================
clk             in     1                        Core clock, 480 MHz
rst_n           in     1                        Core reset, active low, asynchronous
pclk            in     1                        APB clock
presetn         in     1                        APB reset, active low, asynchronous
card_port       in     6                        Fabric port of this card, static
slot_start      out    1                        High in phase 0 of every slot
pkt_valid       in     1                        Packet beat present
pkt_ready       out    1                        Packet beat taken when both are high
pkt_beat        in     ``lps_itm_pkt_beat_t``   Data, flags and start-beat metadata
grant_valid     in     1                        Grant word present, sampled in phase 0
grant_word      in     64                       Grant word
ing_valid       out    1                        Ingress word present, phase 0 only
ing_word        out    64                       Ingress word
cell_valid      out    1                        Cell beat present
cell_first      out    1                        First beat of a cell
cell_data       out    512                      Cell beat
eg_freed        in     4 x 8                    Cumulative freed count per class (CIOQ2)
eg_empty        in     4                        Egress buffer empty per class (CIOQ2)
eg_xoff         in     1                        Egress XOFF (IQ)
m_axi_aw*       out    ``lps_itm_axi_a_t``      Write address, valid and ready
m_axi_w*        out    W data channel           Write data, valid and ready
m_axi_b*        in     ``lps_itm_axi_b_t``      Write response, valid and ready
m_axi_ar*       out    ``lps_itm_axi_a_t``      Read address, valid and ready
m_axi_r*        in     W data channel           Read data, valid and ready
psel ...        both   APB4                     As in the scheduler, ``paddr`` 12 bits
irq             out    1                        Interrupt, active high, level
==============  =====  =======================  =================================================

Byte *i* of a 512-bit beat is held in bits 8\ *i* + 7 to 8\ *i*. Array ports
are packed with index 0 in the least significant position.

2.2 Clocks and resets
---------------------

``clk`` and ``pclk`` are asynchronous. The only crossing is inside
``lps_itm_csr``, where an APB access reaches the core by a request and
acknowledge handshake through ``lps_sync``, as in the scheduler. Both resets
are asserted asynchronously and released synchronously to their own clock.
Each reset reaches the flops with a reset of the other reset domain only
through ``lps_sync``. The held access, loaded in the ``pclk`` domain and read
by the core, and the response, loaded in the core domain and read by the APB
port, carry no reset. ``presetn`` reaches the held access through its load
enable, and ``rst_n`` reaches the response through its load enable. Each is
read only while the handshake holds it stable.
``penable`` can be high while ``psel`` is low, when a bridge shared with
other devices accesses one of them, and the card then ignores it.
Section 12 describes a reset of one domain alone.

3. Slot Timing
==============

3.1 Phases
----------

A phase counter runs from 0 to 7. It is 0 in the ``clk`` cycle in which
``rst_n`` is released and advances at every rising edge after it. That cycle
is phase 0 of slot 0. The card's
slots need not be aligned with the scheduler's, but the system must deliver
each grant word in phase 0 of a card slot and take each ingress word in the
same phase. The scheduler starts its slot 0 two ``clk`` cycles after the
release of its own ``rst_n`` (Lipsia-SCH specification, section 3.1), so a
card whose ``rst_n`` is released two cycles after the scheduler's runs in the
scheduler's phases. The fixed phases are given in the following table.

=====  =========================================================================
Phase  Event
=====  =========================================================================
0      ``grant_word`` sampled. ``ing_word`` driven with ``ing_valid`` high.
       First beat of cell A.
2      Grants of the word received in this slot are pending (section 8.1)
3      Grant A of the word processed in this slot is resolved (section 8.3)
4      Grant B of that word is resolved. First beat of cell B (ITM-CIOQ2).
5      Snapshot taken, arrival records taken from the queue and announced
6      Egress status sampled for the next ingress word
=====  =========================================================================

Cell A occupies ``cell_data`` in phases 0 to 3 and cell B in phases 4 to 7,
one beat per cycle with ``cell_first`` in the first beat. A slot without a
cell for a sub-slot has ``cell_valid`` low in its four cycles. In ITM-IQ only
cell A is used.

3.2 Grant delay
---------------

The word received in slot *s* is processed in slot *s* + *D* - 1, and its
cells and the ingress word that carries its sequence number leave in phase 0
to 7 of slot *s* + *D*. The marker echo passes through the same delay, so
the scheduler measures *D* as part of the link's RTT. *D* is the GRANT_DELAY
register, 4 to 48 slots (24 after reset). The cable RTT plus *D* must be at
most *R* - 1. The slot of margin lets a link whose grant side has slipped by
one slot come up again. Without it every later bring-up of that link ends in
an RTT error.

The delay line holds 64 rows of the 48 upper bits of a word and its receipt
flags. A row written while the card is disabled holds no word and the
receive count of its slot. The card sends its first ingress word in the slot
after the one in which it is enabled, so the first *D* - 1 words it sends
carry such rows.

3.3 Latencies
-------------

The latencies that the testbench measures are given in the following table.

================================================  ============================
Path                                              Latency
================================================  ============================
Write response accepted in phase 0 to 4 of slot   Record in the ingress word
*t*, record queue otherwise empty                 of slot *t* + 1
Write response accepted in phase 5 to 7 of slot   Record in the ingress word
*t*, record queue otherwise empty                 of slot *t* + 2
Grant word received in slot *s*                   Cells in slot *s* + *D*
================================================  ============================

4. Cell Format
==============

This section is shared with the egress reassembly engine and the multi-plane
load balancer.

4.1 Cell
--------

A fabric cell is 256 bytes: a 16-byte header (bytes 0 to 15) and 240 bytes
of payload (bytes 16 to 255). The payload is a run of segments from payload
byte 0, followed by zero bytes up to the end of the cell. The cell leaves on
``cell_data`` as four beats, beat *k* holding bytes 64\ *k* to
64\ *k* + 63. In DRAM a cell occupies 256 consecutive bytes, byte *i* at
address *a* + *i*, and is moved as 4 beats of 512 bits (ITM-IQ) or 2 beats
of 1,024 bits (ITM-CIOQ2).

4.2 Cell header
---------------

The header is the 128-bit value *H* whose byte *i* is cell byte *i*
(``lps_itm_cell_hdr_t``). Its fields are listed in the following table.

=======  ========  =============================================================
Bits     Field     Meaning
=======  ========  =============================================================
127:55   reserved  Zero
54       null      Null cell, sent for a grant without a cell
53:48    source    Fabric port of the card (``card_port``)
47:42    output    Output of the VOQ
41:40    class     Class of the VOQ
39:24    seq       Cell sequence number of the VOQ. The cells of one VOQ are
                   numbered 0, 1, 2 and so on after core reset, wrapping at
                   65,536
23:16    used      Payload bytes used, segment headers included (1 to 240). 0
                   in a null cell
15:0     crc       CRC-16 over bits 127:16
=======  ========  =============================================================

The CRC is CRC-16 CCITT with polynomial 0x1021, initial value 0xFFFF, bit
127 first, no reflection and no final XOR, as for the control words
(``lps_itm_pkg::lps_itm_hdr_crc``). A null cell carries the null flag, the
source, the output and class of its grant, seq 0, used 0 and a zero payload.

4.3 Segments
------------

Every segment starts with a 4-byte segment header, the 32-bit value whose
byte *i* is at the segment's byte *i* (``lps_itm_seg_hdr_t``), followed by
its data bytes. Its fields are listed in the following table.

=======  ========  =============================================================
Bits     Field     Meaning
=======  ========  =============================================================
31:30    reserved  Zero
29:16    pkt_len   Length field of the packet, on the first segment only
15:11    reserved  Zero
10       abort     The packet was aborted. Set on its last segment only
9        last      The segment holds the packet's last stored byte
8        first     The segment holds the packet's first byte
7:0      length    Data bytes of the segment, 1 to 236
=======  ========  =============================================================

A packet is a run of segments in consecutive cells of its VOQ. Only its first
segment can start after payload byte 0, and every segment but its last ends
at payload byte 239. A segment header never splits across cells, and a cell
with fewer than 5 free payload bytes is closed.

4.4 Worked example
------------------

Two packets of 100 and 200 bytes to an empty VOQ, with no token in the
close-rate bucket at the end of the first packet, give the cells of the
following table. The first cell closes as full inside the second packet, and
the second cell is closed later by the flush sweep.

=====  ====================================================================
Cell   Payload
=====  ====================================================================
0      Segment of packet 1 (first, last, length 100, pkt_len 100) at payload
       bytes 0 to 103. Segment of packet 2 (first, length 132, pkt_len 200) at
       bytes 104 to 239. Used 240.
1      Segment of packet 2 (last, length 68) at payload bytes 0 to 71. Used
       72. Bytes 72 to 239 zero.
=====  ====================================================================

5. Packet Path
==============

5.1 Packet input
----------------

A packet is a run of beats from a start beat (``sop``) to an end beat
(``eop``), with 64 bytes in every beat but the end beat, which holds 64 -
``empty`` bytes. The start beat carries the output, class and length field
(64 to 9,216 bytes). Packets do not interleave. A beat outside a packet is
taken and discarded.

``pkt_ready`` is low during core reset. A start beat is taken no sooner than
three cycles after the previous start beat, so ``pkt_ready`` can be low in
the two cycles after a start beat. Apart from this it is low only while a
full cell waits for room in the write buffer. Beats are packed in the order in which
they are taken. While a closed cell waits for room in the write buffer, the
beats already taken wait behind it, so the claim release of an end beat
(section 5.2), a page take and the age of a cell (section 5.4) can start as
late as the cycle in which that cell enters the buffer. At 100 Gb/s no 64-byte packet
starts within three cycles of the previous one, so the input is never held
back at line rate while the write buffer has room.

A packet is dropped whole, and counted, for the reasons of the following
table, checked in this order at its start beat. The beats of a dropped packet
are taken at full rate and discarded.

=============  =================================================================
Reason         Cause
=============  =================================================================
metadata       Output at or above the build's outputs, or length below 64 or
               above 9,216
not ready      The card is disabled or the free list is being built
admission      The admission rule of section 5.2 fails
=============  =================================================================

The bytes delivered are 64 (*k* - 1) + 64 - ``empty`` for a packet of *k*
beats. Bytes beyond the length field are not stored. A packet whose bytes
delivered differ from its length field, or whose end beat has ``err`` set, is
aborted: it is stored as delivered, up to the length field, and the abort
flag is set in its last segment. Its earlier cells may already be in DRAM.

5.2 Admission
-------------

A packet of length *L* can open at most *n* = ceil(*L* / 236) cells and can
need at most *p* = ceil(*n* / 16) new pages. Each VOQ *v* has a cell claim
*C*\ :sub:`v`, the cells it holds (the open cell included) plus the cells
that admitted packets may still open. The card has *F* pages neither taken
nor reserved. The packet is admitted when all of the following hold, with
*c* its class, *a*\ :sub:`c` the class's alpha code and *A* the ADM_RESERVE
register:

- *F* - *p* >= *A*
- *C*\ :sub:`v` + *n* <= cap\ :sub:`c`
- *C*\ :sub:`v` + *n* <= *F* x 2\ :sup:`a_c`, which is alpha x 16 x *F* with
  alpha = 2\ :sup:`a_c` / 16 from 1/16 to 16

The counts change as given in the following table.

=====================================  ===================================
Event                                  Change
=====================================  ===================================
Packet admitted                        *C*\ :sub:`v` += *n*, reserved += *p*
Cell opened at index 0 of a new page   Page taken: free -= 1, reserved -= 1
End beat packed                        *C*\ :sub:`v` -= *n* - cells opened,
                                       reserved -= *p* - pages taken
Cell departs or is discarded           *C*\ :sub:`v` -= 1
Last cell of a page departs            Page returned: free += 1
=====================================  ===================================

*F* = free - reserved. A start beat accepted in slot *u* sees every change
made by the packets before it and every departure of a cell that left in a
slot before *u*. A departure in slot *u* or *u* + 1 may or may not be seen
(order free). Because every page a packet can need is reserved at its
start beat, a cell never finds the free list empty. The partly used tail
page of a VOQ counts as taken.

5.3 Packing
-----------

Each VOQ has at most one open cell, with a fill *f* of payload bytes used. An
admitted packet is packed into the open cell of its VOQ, or into a new cell
when there is none. Its first segment starts at payload byte *f*. When a
segment reaches payload byte 239 and the packet has more bytes to store, the
cell is closed as full and the packet continues in a new cell of the same VOQ
with a segment at payload byte 0. At the end beat the last segment is
completed, and the cell is closed when fewer than 5 payload bytes are free.
Otherwise it is closed early when the VOQ holds no other cell that has not
departed and the close-rate bucket has a token, and stays open when not.

A packet to the VOQ of the packet before it continues in the same open cell,
and back-to-back packets to one VOQ lose no bytes.

5.4 Close-rate bucket and flush sweep
-------------------------------------

Every early close (at a packet end or by the sweep) takes one token from the
close-rate bucket. Full closes take none. A token is added every BUCKET.rate
slots up to BUCKET.depth tokens. After core reset the bucket is empty. A write
that lowers the depth below the tokens held cuts them to the new depth. A
write of the rate does not restart the interval in progress, so the next
token comes at most the new rate of slots after the write, at a point that is
order free.

The flush sweep visits VOQ (8 *s* + *ph*) mod *V* in phase *ph* of slot *s*,
so every VOQ is visited once every 32 slots in the shipped builds. A visited
VOQ whose cell has been open for at least FLUSH_TIMEOUT slots is queued for a
close. The age of a cell counts the slot starts since the slot in which its
first byte was packed. A visited VOQ is queued unless it is queued already. The queue is served in order, one close
per token. A queued VOQ whose cell has closed in the meantime leaves the
queue without a close, and a queued VOQ with a packet in progress waits until
the packet's end beat has been packed. A cell open longer than the timeout
therefore closes within the timeout plus 32 slots, plus the wait for tokens
and for room in the write buffer.

5.5 Close
---------

At close the cell takes its VOQ's next cell sequence number, its header is
written and sealed, and it goes to the write buffer. Its DRAM location is the
next cell of its VOQ's list (section 6.1). The write buffer holds
``wbuf_cells`` cells, each from its close until its last beat has left the
buffer for the W channel. A full write buffer holds the cell in the packer
and ``pkt_ready`` low.

Cells leave the card at the rate of their arrival records, at most two per
slot, because a write response waits for room in the record queue. Packets
that need more than two cells per slot for long therefore fill the write
buffer and are held back, whatever the DRAM bandwidth.

6. Queues and Pages
===================

6.1 Pages and the free list
---------------------------

The DRAM region starts at DRAM_BASE (4 KB aligned) and holds DRAM_PAGES pages
of 16 cells. Cell *i* of page *g* is at DRAM_BASE + 4096 *g* + 256 *i*. Every
VOQ is a list of pages linked through an on-chip link RAM, and the free pages
form a list through the same RAM. Each VOQ has three cell pointers: tail (the
location of its next cell to close), fetch (its next announced cell to read)
and head (its next cell to depart). A page is returned to the free list when
its last cell departs. The fetch pointer runs ahead of the head pointer, so a
page is never freed while a fetch can still read it.

Each VOQ can keep one partly used tail page while it holds no cell, and every
admitted packet reserves at least one page. DRAM_PAGES must therefore be at
least *V* + ADM_RESERVE + 3, or an idle card can hold every page as a tail
page and drop every packet.

The free list is built by a walk over every page, one page per cycle,
starting in the core cycle after CTRL.enable is set, and packets are dropped
as not ready until it is done (STATUS.ready).

6.2 Write and announce
----------------------

Every closed cell is written to DRAM in one burst. When its write response
is accepted, its VOQ joins the arrival record queue. Each ingress word
carries the first two records of the queue, or fewer. A cell is announced
when its record is sent. Only then does it count in the VOQ's occupancy and
may it be fetched, so a read never overtakes the write of its cell and the
snapshot never counts a cell whose record is still queued.

A write response with an error is counted and raises the interrupt. The cell
is still announced, and its read fails the header checks of section 8.3, so
it departs as a null cell.

The occupancy of a VOQ is the count of its announced cells that have not
departed, and it is what the snapshot reports, saturating at 511.

7. DRAM Port
============

The AXI4 port uses the fixed IDs 0 for writes and 1 for reads, so responses
return in order. Every burst moves one cell: INCR, ``len`` 3 with ``size`` 6
in ITM-IQ and ``len`` 1 with ``size`` 7 in ITM-CIOQ2, all write strobes set,
``cache`` 0011, ``lock``, ``prot`` and ``qos`` zero. The W beats of a burst
are never sent before its AW. At most ``wbuf_cells`` writes and
``head_cells`` reads are outstanding. ``bready`` is low while the record
queue is full, and ``rready`` is high outside core reset.

A response other than OKAY (``resp`` not 00) is an error. A read is in error
when any of its beats is.

The memory must sustain one cell written and *G* cells read per slot (30.7
GB/s in ITM-IQ and 46 GB/s in ITM-CIOQ2 at 480 MHz), with every read
completing, from the AR handshake to its last R beat, at least 2 slots within
*D*. Reads use at most half of the read channel's cycles in either build.

8. Grants, Fetch and Departure
==============================

8.1 Receipt
-----------

A grant word received in slot *s* that the link accepts (section 9) has
each valid grant counted as pending for its VOQ in phase 2 of slot *s*.
Each VOQ has *P*\ :sub:`v` pending grants, *A*\ :sub:`v` announced cells
that have not departed (its occupancy) and *R*\ :sub:`v` cells fetched that
have not departed.

8.2 Fetch
---------

A read of VOQ *v* is issued when *R*\ :sub:`v` < *P*\ :sub:`v`,
*R*\ :sub:`v` < *A*\ :sub:`v` and the head cache has a free entry. The read
takes the VOQ's fetch pointer and an entry, and *R*\ :sub:`v` grows by one.
The counts that decide a read are those held two core cycles before it takes
its entry, and its AR handshake follows later. After a late grant a read can
therefore fetch one cell more than the pending grants, and that cell stays at
the head for a later grant.
The cell lands in its entry. The head cache keeps the entries of each VOQ in
fetch order. No late cell occurs while the head cache holds *G* x *D* entries
and reads meet the latency of section 7.

8.3 Departure
-------------

When the word is processed, each valid grant of the word takes the first
fetched cell of its VOQ, grant A in phase 3 and grant B in phase 4. The
outcomes are listed in the following table. A cell has landed when the last
beat of its read was accepted before the phase of its grant.

==============================================  ============  ==============================  ===========
Case                                            Cell output   Counts                          Counted as
==============================================  ============  ==============================  ===========
*A*\ :sub:`v` = 0                               Null cell     Unchanged                       Phantom
*A*\ :sub:`v` > 0 and *R*\ :sub:`v` = 0, or     Null cell     Unchanged. The cell stays at    Late
the first fetched cell has not landed                         the head for a later grant
First fetched cell landed with a good response  The cell      *A*\ :sub:`v`, *R*\ :sub:`v`    Cell
and a header with a good CRC, the VOQ's output                and *C*\ :sub:`v` -1, head
and class and the VOQ's expected sequence                     and expected sequence advance
First fetched cell landed with an error         Null cell     As for a cell, which is         Read error,
response, or its header fails one of those                    discarded                       interrupt
checks
==============================================  ============  ==============================  ===========

*P*\ :sub:`v` drops by one for every processed grant. The expected sequence
of a VOQ counts from 0 after core reset. A failed write leaves an older cell
at the address, of another VOQ or of this one, and the checks catch it except
for a cell of the same VOQ exactly 65,536 cells older. Two grants of one word
to one VOQ take its first and second fetched cells in that order.

A late cell leaves the scheduler's image one lower than the occupancy until
the snapshot of that VOQ repairs it. A word with late cells is still reported
as applied.

9. Control Link
===============

9.1 Receipt checks and lock
---------------------------

The card keeps a receive count that advances by one per slot. A word is
received in slot *s* when ``grant_valid`` is high in phase 0 and the card is
enabled. It is accepted, and applied when processed, under the rules of the
following table.

==========================================  ====================================
Word received                               Outcome
==========================================  ====================================
Missing, or bad CRC                         Not accepted, position missed
Good CRC with the marker bit                Accepted. The card locks: the
                                            receive count becomes the word's
                                            ``seq``
Good CRC, no marker bit, card not locked    Not accepted, position missed
Good CRC, locked, ``seq`` equal to the      Accepted
receive count
Good CRC, locked, other ``seq``             Not accepted, position missed,
                                            sequence error
During a withhold                           Not accepted, position missed
==========================================  ====================================

The receive count of each received word goes with it through the delay line
and is the ``seq`` of the ingress word that leaves with it. Before the first
lock the count runs from 0 at slot 0.

An unlocked card takes no grants but those of a marker word. A scheduler
brings a link up with a marker, so in normal operation every grant arrives
after a lock, and a card that has dropped lock or has been enabled again
with another *D* sends no cell against a word whose slot it cannot place.

After LOCK_LOSS consecutive sequence errors, counted over slots with an
accepted or sequence-error word, the card drops lock and withholds its
ingress words in slots *s* + 1 to *s* + 256, where *s* is the slot of the last
error. No scheduler threshold setting keeps a link up over 256 slots without
words. After the withhold the card sends words again, unlocked, and waits for
a new marker. The withhold stops no departure of a word accepted before it.
During a withhold every word is refused, a marker word included. The run of
sequence errors is compared with LOCK_LOSS at each sequence error, so a write
that lowers LOCK_LOSS below the current run takes effect at the next error.

9.2 Ingress word
----------------

The ingress word of slot *t* + 1 is built in slot *t* from the word processed
in slot *t*, in the format of the scheduler specification (section 4.2). Its
fields are filled as given in the following table.

============  ==================================================================
Field         Value
============  ==================================================================
seq           Receive count of the processed word
arr_count,    The first two records of the queue at phase 5 of slot *t*, in
arrivals      queue order. Records are taken only when the word is sent.
snap_count    Occupancy of VOQ (seq[7:2], seq[1:0]) after the departures of
              the processed word and before its own records, saturating at
              511. Zero for an output at or above the build's outputs.
status        Bit *k* set when the word with ``seq`` - *k* was accepted, for
              positions from the last lock on. Zero before the first lock.
              For a word received before a lock and processed after it, the
              bits of positions before that lock are free.
egress_fc     ITM-CIOQ2: ``eg_freed`` of class seq[1:0]. ITM-IQ: bit 18 is
              ``eg_xoff``, bits 25:19 zero. Sampled in phase 6 of slot *t*.
egress_empty  ITM-CIOQ2: ``eg_empty`` of class seq[1:0]. ITM-IQ: zero.
marker_echo   Set when the processed word is an accepted marker word
============  ==================================================================

No ingress word is sent while the card is disabled or withholding. Before
lock the card still sends a word every slot and drains its record queue,
because the scheduler repairs lost records from snapshots. A link that the
scheduler takes down and brings up again changes nothing in the card but the
receive count, which the new marker sets.

10. Order of Effects
====================

The reference model steps through slot *t* in the following order, which is
that of the hardware.

1. Drive the ingress word and cell A of slot *t*, built in slot *t* - 1.
2. Receive the grant word of slot *t*. Check it, update the lock and the
   receive count, and write it to the delay line.
3. Count the grants of the accepted word as pending (phase 2).
4. Process the word received in slot *t* + 1 - *D*: grant A (phase 3), then
   grant B (phase 4), each against the counts left by the steps before and by
   the reads landed before its phase.
5. Take the snapshot, then take up to two records whose write responses were
   accepted before phase 5, and announce their cells (phase 5).
6. Sample the egress status (phase 6).
7. Release the departed cells at the start of slot *t* + 1, when they leave.

Packets, closes, writes and fetches proceed cycle by cycle between these
points.

11. Contention
==============

The outcome where requests meet on one VOQ, page or register is given in the
following table.

======================================  =======================================
Meeting                                 Outcome
======================================  =======================================
Two grants of one word to one VOQ       Grant A takes the first fetched cell,
                                        grant B the second
A sweep close and an end-of-packet      The end beat is packed first. The
close of one VOQ in one cycle           sweep entry then finds the cell closed
                                        or still open and acts on that
A sweep close and a start beat on one   Order free. The packet goes into the
VOQ                                     cell or into a new one
Departure and admission on one VOQ      The admission sees the departures of
                                        earlier slots. One of the same or the
                                        next slot is order free (section 5.2)
Departure and end-of-packet close on    The close sees the departures of
one VOQ                                 earlier slots. One of the same or the
                                        next slot is order free
Receipt, departure and announce on one  In the order of section 10
VOQ in one slot
Read of the VOQ status window against   The value before or after the change
a change                                (order free)
Read of a counter against an increment  The value before or after (order free)
Write of GRANT_DELAY, DRAM_BASE or      Refused with ``pslverr`` while
DRAM_PAGES                              CTRL.enable is set, so they never
                                        change during traffic
Write of FLUSH_TIMEOUT, BUCKET,         Takes effect in one core cycle
ADM_*, LOCK_LOSS, IRQ_*, VOQ_SEL        between the first cycle of the APB
during traffic                          access and the cycle in which
                                        ``pready`` is high. Events before
                                        that cycle use the old value, events
                                        from it on the new one
======================================  =======================================

12. Resets
==========

The registers live in the core domain and are reset by ``rst_n``. The APB
port holds the access state machine, which is reset by ``presetn``, and the
request to the core, which is clocked by ``pclk`` and reset by ``rst_n``. An
APB reset therefore never disturbs a request that the core is carrying out.

12.1 APB access timing
----------------------

An edge count in this section starts at the first edge after the change it
refers to. A change within the setup time of an edge, or a reset released
within the recovery time of an edge, can be caught at that edge or at the
next one, and the count can then start at either.

The port takes an access at the first ``pclk`` edge of the access at which
every condition of the following table holds. The access waits with
``pready`` low until then, so the take can be later than the edge that
samples the setup phase.

=========================  ======================================================
Condition                  First ``pclk`` edge at which it holds
=========================  ======================================================
Port out of APB reset      Sixth edge after ``presetn`` is released
Core seen up               Fifth edge after ``rst_n`` is released (section 12.2)
Previous acknowledge low   Third edge after the core lowers the acknowledge of
                           the previous access
Request side free          Third edge after the request side is free. Applies
                           only to the first access after an APB reset
                           (section 12.3).
=========================  ======================================================

An access that is taken at edge *S* runs as given in the following table.

=====================================  ==========================================
Step                                   Edge
=====================================  ==========================================
Request to the core raised             ``pclk`` edge *S* + 3
Access carried out                     Fifth ``clk`` edge after the request rises
Acknowledge raised                     Sixth ``clk`` edge after the request rises
``pready`` raised, request lowered     Third ``pclk`` edge after the acknowledge
                                       rises
Acknowledge lowered                    Third ``clk`` edge after the request falls
Next access can be taken               Third ``pclk`` edge after the acknowledge
                                       falls
=====================================  ==========================================

The setup phase of an access that follows back to back is sampled two
``pclk`` edges after ``pready`` was raised, before the acknowledge is seen
low, so that access is taken later than its setup edge.

12.2 Core reset
---------------

A core reset alone clears every cell, count, page, pointer, register and
counter and restarts the slot timer. While ``rst_n`` is low ``pkt_ready``,
``ing_valid``, ``cell_valid``, every AXI valid and ready, are low. The DRAM
controller must be reset with the core, because the AXI port starts again
from idle.

The APB port sees the core reset through synchronizers. It treats the core
as in reset from the third ``pclk`` edge after ``rst_n`` falls to the fourth
``pclk`` edge after ``rst_n`` rises. An access that the port has not taken
when one of these edges samples it completes with ``pslverr`` at the next
edge. An access that is waiting for the core at the third edge after the fall
completes with ``pslverr`` at the fourth, unless the core has answered it
before. An access whose setup phase is sampled after the fourth edge after
the release completes normally.

12.3 APB reset
--------------

An APB reset alone returns the access state machine to idle and leaves the
core running with its current registers. While ``presetn`` is low ``pready``
is low and no access is accepted. An access that ``presetn`` ends before it
completes is either carried out in full by the core or dropped, and is never
carried out in part. The outcome is given in the following table, where *S*
is the edge at which the port took the access. A read has no effect in
either case.

==================================================  ======================
``presetn`` falls                                   Access
==================================================  ======================
Before the port takes the access or before *S* + 1  Dropped
Within the setup time of edge *S* + 1               Carried out or dropped
After edge *S* + 1                                  Carried out
==================================================  ======================

After the release the port takes the first access at the first edge at which
the conditions of section 12.1 hold, and not before the sixth ``pclk`` edge.
The request side is free from the latest of the following edges, each
counted for the last access that was carried out:

* The third ``pclk`` edge after the core lowers its acknowledge.
* The fourth ``pclk`` edge after its APB request falls. The request falls at
  the edge that raises ``pready``, or when ``presetn`` falls if that is
  earlier.
* When ``presetn`` fell before the first ``pclk`` edge after its APB request
  fell, the third ``pclk`` edge after the port sees the core up again. After
  an APB reset alone this is the third edge after the release, so the first
  access is then taken at the ninth edge at the earliest.
* After a core reset, the third ``pclk`` edge after the port sees the core
  up.

An access that starts in the first cycle after ``presetn`` is released waits
for this take and then completes normally.

12.4 Interrupt
--------------

``irq`` is driven in the ``pclk`` domain through a two-stage synchronizer
from a core flop that is set while any enabled IRQ_STATUS bit is set. It follows a change
of IRQ_STATUS or IRQ_ENABLE at the second ``pclk`` edge after the next
``clk`` edge, which is at most one ``clk`` cycle and three ``pclk`` cycles
after the change and can be after the ``pready`` of the write that made it.
``irq`` is low while ``presetn`` is low and shows the level of the core again
on the second ``pclk`` edge after ``presetn`` is released.

13. Errors
==========

The events of the card are counted in 32-bit wrapping counters, listed with
the registers in section 14. A write response with an error, the departure
of a null cell for a read error and a loss of lock each set a bit of
IRQ_STATUS.

14. Register Map
================

14.1 Registers
--------------

The APB data bus is 32 bits and every register is word aligned. An unmapped
address answers with ``pslverr``. Reserved bits read as zero and are ignored
by a write. A write to a read-only register or counter completes without
``pslverr`` and changes nothing. A write changes the bytes whose ``pstrb``
bit is high, and a range check applies to the field after the merge. The map
is given in the following table.

=======  =============  ====  =======================================================
Address  Register       Type  Fields (reset value)
=======  =============  ====  =======================================================
0x000    BUILD_ID       RO    31:24 identifier 0x4C, 23:20 major version, 19:16
                              minor version, 15:8 0x40 plus *G*, 7:0 the outputs
                              as two decimal digits
0x004    CTRL           RW    0 enable (0). Set only: a write of 0 while it is 1
                              completes with ``pslverr``
0x008    STATUS         RO    0 ready, 1 building, 2 locked, 3 withholding,
                              30:16 free pages (0 until the walk is done)
0x00C    GRANT_DELAY    RW    5:0 *D* (24), 4 to 48
0x010    FLUSH_TIMEOUT  RW    15:0 slots (32), 1 to 65,535
0x014    BUCKET         RW    7:0 rate in slots per token (4), 15:8 depth (8), each
                              1 to 255
0x018    DRAM_BASE_LO   RW    31:12 address bits 31:12 (0)
0x01C    DRAM_BASE_HI   RW    7:0 address bits 39:32 (0)
0x020    DRAM_PAGES     RW    14:0 pages (all of the build), 1 to the build's pages
0x024    ADM_RESERVE    RW    14:0 pages (0)
0x028    LOCK_LOSS      RW    7:0 sequence errors (4), 1 to 255
0x02C    IRQ_STATUS     W1C   0 write error, 1 read error, 2 lock lost
0x030    IRQ_ENABLE     RW    Same bits as IRQ_STATUS (0)
0x034    VOQ_SEL        RW    7:0 VOQ {output, class} (0)
0x038    VOQ_OCC        RO    18:0 occupancy *A*\ :sub:`v` of the selected VOQ
0x03C    VOQ_CELLS      RO    18:0 cell claim *C*\ :sub:`v`
0x040    VOQ_PAGES      RO    14:0 pages taken by the VOQ and not returned
0x050    ADM_CLASS0     RW    18:0 cap in cells (all ones), 27:24 alpha code (4),
                              0 to 8
0x054    ADM_CLASS1     RW    As ADM_CLASS0
0x058    ADM_CLASS2     RW    As ADM_CLASS0
0x05C    ADM_CLASS3     RW    As ADM_CLASS0
=======  =============  ====  =======================================================

This version of the card is 0.1, so BUILD_ID reads 0x4C014164 in ITM-IQ,
0x4C014264 in ITM-CIOQ2, 0x4C014108 in itm_iq8 and 0x4C014208 in itm_cioq8.

A VOQ_SEL that names an output at or above the build's outputs reads back as
written, and VOQ_OCC, VOQ_CELLS and VOQ_PAGES then read zero.

STATUS.withholding is 1 from the slot of the last error, *s*, to slot
*s* + 256.

A write whose merged field is out of its range, and a write of GRANT_DELAY,
DRAM_BASE_LO, DRAM_BASE_HI or DRAM_PAGES while CTRL.enable is 1, completes
with ``pslverr`` and leaves the register unchanged.

14.2 Counters
-------------

The counters are read only and are listed in the following table. The packet
counters step when the admission of the packet is decided, which is at most
four cycles after its start beat is taken. Admission is decided in the order
of the start beats. Every other counter, each IRQ_STATUS bit, STATUS and the
VOQ status window change within 16 core cycles of their event. The window
follows a write of VOQ_SEL within 16 core cycles, so a read that starts
sooner can return the counts of the previous VOQ. An event in the
cycle in which a write clears its IRQ_STATUS bit leaves the bit set.

=======  ===================  ==============================================
Address  Counter              Counts
=======  ===================  ==============================================
0x100    CNT_PKT_ACCEPTED     Packets admitted
0x104    CNT_DROP_META        Packets dropped for their metadata
0x108    CNT_DROP_NOT_READY   Packets dropped while not ready
0x10C    CNT_DROP_ADMISSION   Packets dropped by the admission rule
0x110    CNT_ABORT            Packets aborted
0x114    CNT_CELL_CLOSED      Cells closed
0x118    CNT_EARLY_CLOSE      Early closes (tokens taken)
0x11C    CNT_CELL_ANNOUNCED   Records sent
0x120    CNT_CELL_DEPARTED    Cells sent
0x124    CNT_NULL_LATE        Null cells, late
0x128    CNT_NULL_PHANTOM     Null cells, phantom
0x12C    CNT_NULL_READ_ERR    Null cells, read error
0x130    CNT_GRANT_CRC        Grant words with a bad CRC
0x134    CNT_GRANT_SEQ        Grant words with a sequence error
0x138    CNT_GRANT_MISSING    Slots without a grant word while enabled
0x13C    CNT_LOCK_LOST        Losses of lock
0x140    CNT_DRAM_WRITE_ERR   Write responses with an error
0x144    CNT_DRAM_READ_ERR    Reads with an error response
0x148    CNT_CELL_WRITTEN     Write responses without an error
=======  ===================  ==============================================

The class counters are listed in the following table, for class *c* from 0
to 3 at the address 0x180 + 16 *c* plus the offset. A packet is counted in
the class of its start beat. Its bytes are its length field, for a dropped
packet as for an admitted one, so a packet with a length field out of range
adds that field. A packet dropped for any reason of section 5.1 is counted as
dropped, and an aborted packet as accepted. The byte counters wrap like the
others. When every length field matches the bytes delivered, a byte counter
wraps after no less than 0.34 s at 100 Gb/s (2\ :sup:`32` bytes at
12.5 GB/s), so software reads it at least that often. Packets whose length
field exceeds the bytes delivered can make it wrap sooner.

======  ==========================  ========================================
Offset  Counter                     Counts
======  ==========================  ========================================
0x0     CNT_C\ *c*\ _PKT_ACCEPTED   Packets of class *c* admitted
0x4     CNT_C\ *c*\ _BYTE_ACCEPTED  Length fields of the packets of class
                                    *c* admitted
0x8     CNT_C\ *c*\ _PKT_DROPPED    Packets of class *c* dropped
0xC     CNT_C\ *c*\ _BYTE_DROPPED   Length fields of the packets of class
                                    *c* dropped
======  ==========================  ========================================
