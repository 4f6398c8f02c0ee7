==================================
Lipsia-SCH Interface Specification
==================================

1. Design
=========

Lipsia-SCH schedules a single-stage, bufferless 64 x 64 crossbar. Time is
divided into cell slots of eight cycles of the core clock. In every slot each
of the 64 ingress control links delivers one word, the block updates its image
of the 16,384 virtual output queues (64 inputs x 64 outputs x 4 classes),
computes one matching (build IQ64) or two (build CIOQ2), sends one grant word
on every port and drives the crossbar configuration for the cells that reach
the crossbar in that slot.

The line cards hold the VOQs and the cells. The block holds only an image of
their occupancy. It learns arrivals from arrival records, corrects the image
from a rotating occupancy snapshot, and tracks the grants that are still in
flight in a per-input history ring.

The two shipped builds differ as shown in the following table.

=============  =========================  ===================================
Build          Matchings per slot         Egress flow control
=============  =========================  ===================================
IQ64           1 (engine A)               Per-output XOFF
CIOQ2          2 (engines A and B)        Per-output, per-class credits
=============  =========================  ===================================

A third configuration of the same RTL with 4 ports and 2 classes is used for
formal proofs only.

Throughout this document *P* is the number of ports, *C* the number of
classes, *s* the slot number and *R* the alignment target in slots.

2. Ports
========

2.1 Top-level ports
-------------------

The top level ``lps_top`` takes the configuration struct ``CFG``. The wrappers
``lps_iq64_top`` and ``lps_cioq2_top`` fix it to ``LPS_CFG_IQ64`` and
``LPS_CFG_CIOQ2``. Their ports are listed in the following table. *E* is the
number of engines (1 in IQ64, 2 in CIOQ2).

==================  =====  =============  ==========================================
Port                Dir    Width          Description
==================  =====  =============  ==========================================
clk                 in     1              Core clock, 480 MHz
rst_n               in     1              Reset of the core, active low, asynchronous
pclk                in     1              APB clock
presetn             in     1              APB reset, active low, asynchronous
rx_valid            in     P              Ingress word present, sampled in phase 0
rx_word             in     P x 64         Ingress control words
tx_valid            out    P              Grant word present, phase 0 only
tx_word             out    P x 64         Grant words
slot_start          out    1              High in phase 0 of every slot
xbar_cfg            out    E x P x 7      Crossbar configuration per engine and output
psel                in     1              APB4 select
penable             in     1              APB4 enable
pwrite              in     1              APB4 write
paddr               in     14             APB4 byte address
pwdata              in     32             APB4 write data
pstrb               in     4              APB4 write strobes
pprot               in     3              APB4 protection, ignored
prdata              out    32             APB4 read data
pready              out    1              APB4 ready
pslverr             out    1              APB4 error
irq                 out    1              Interrupt, active high, level
==================  =====  =============  ==========================================

Array ports are packed with index 0 in the least significant position. Port
*p* of ``rx_word`` occupies bits ``64p+63`` to ``64p``. Entry ``[e][o]`` of
``xbar_cfg`` is the configuration of output *o* for the cells of engine *e*
and is a ``lps_xbar_t`` (bit 6 valid, bits 5:0 input).

2.2 Clocks and resets
---------------------

``clk`` and ``pclk`` are asynchronous to each other. The only crossing is
inside ``lps_csr``, where an APB access is passed to the core by a
request/acknowledge handshake through ``lps_sync``. ``pclk`` may be slower or
faster than ``clk``. The block is signed off with ``pclk`` at up to 500 MHz.
``penable`` can be high while ``psel`` is low, when a bridge shared with
other devices accesses one of them, and is then ignored.

Both resets are asserted asynchronously and must be released synchronously to
their own clock by the system. ``rst_n`` resets only the first stage of a
registered distribution (``lps_reset``). That stage is one flop, and it clears
a second stage of one flop for each unit instance and one for the register
block and ``slot_start``. Each flop of the second stage resets the flops of
its unit. The outputs of the second stage are called the core reset below.
A unit without flops, such as ``lps_credit`` in IQ builds, leaves its copy
without a load, and synthesis removes it. A flop of either stage is
cleared asynchronously by the stage before it and loads 1 at every ``clk``
edge. The core reset therefore falls when ``rst_n`` falls, after the clear to
output delays of the two stages and without a ``clk`` edge, and rises at the
second ``clk`` edge after ``rst_n`` is released. Every unit leaves reset at
that edge. ``rst_n`` may be low for any time that meets the minimum pulse
width of the first stage's flop, and ``presetn`` for any time that meets the
minimum pulse width of the flops it clears. Neither pulse needs to span an
edge of its clock.

Inside ``lps_csr`` each reset reaches the flops with a reset of the other
reset domain only through ``lps_sync``. The held
access, loaded in the ``pclk`` domain and read by the core, and the response,
loaded in the core domain and read by the APB port, carry no reset.
``presetn`` reaches the held access through its load enable, and the core
reset reaches the response through its load enable. Each is read only while the
handshake holds it stable, so either reset can be asserted at any time. A
reset of one domain alone is described in section 12.

3. Slot Timing
==============

3.1 Phases
----------

A phase counter runs from 0 to 7. It is 0 from the release of the core reset
(section 2.2) and advances at every rising edge after it. If ``rst_n`` is
released in ``clk`` cycle *c*, that is after the edge that starts cycle *c*,
the core reset is released after the edge that starts cycle *c* + 2, and
cycle *c* + 2 is phase 0 of slot 0. Its closing edge samples the first
``rx_word``. ``slot_start``
is high in every phase 0. The slot number *s* counts slots from 0 after core
reset, and the grant sequence number of slot *s* is ``s mod 256``.

The fixed phases are given in the following table.

=====  ==================================================================
Phase  Event
=====  ==================================================================
0      ``rx_word`` sampled. ``tx_word`` driven with ``tx_valid`` high.
       CIOQ2: engine B samples its requests.
2      Decoded operations of the word of this slot are ready
3      Engine A validates and commits
4      Engine A samples its requests. The operation window starts.
7      CIOQ2: engine B validates and commits
=====  ==================================================================

``xbar_cfg`` changes only at the start of phase 0 and is held for all eight
cycles of the slot.

3.2 Matchings and latency
-------------------------

Matching m\ :sub:`s` of engine A samples its requests in phase 4 of slot *s*,
runs three request-grant-accept iterations in the next six cycles, and is
validated and committed in phase 3 of slot *s* + 1. In CIOQ2, matching
m\ :sup:`B`\ :sub:`s` of engine B samples in phase 0 of slot *s* + 1 and
commits in phase 7 of slot *s* + 1.

The internal latency *L* is 2 slots. A grant of m\ :sub:`s` for input *p*
departs in the grant word of slot *s* + *L* + *d*\ :sub:`p`, where
*d*\ :sub:`p` = *R* - *r*\ :sub:`p` is the port's alignment delay (section 6).
The crossbar configuration of m\ :sub:`s` is driven in slot *s* + *L* + *R*.

An arrival record in the word sampled in slot *s* is visible to the requests
of m\ :sub:`s+1`. On an idle switch a grant for it departs at the earliest in
slot *s* + 3 at a port with delay 0. The latency from arrival word to grant
word is therefore 3 slots at delay 0, and 3 + *d*\ :sub:`p` slots at a port
with delay *d*\ :sub:`p`.

3.3 Requirement on the line card
--------------------------------

The cell for a grant in grant word *q* must reach the crossbar in the slot in
which ingress word *q* is sampled by the block. Because every port's control
loop is made *R* slots long by its delay, the crossbar configuration driven in
that slot belongs to the same matching.

4. Control Words
================

4.1 CRC
-------

Both words are protected by CRC-16 CCITT with the parameters in the following
table.

================  =========================================
Parameter         Value
================  =========================================
Polynomial        0x1021 (x\ :sup:`16` + x\ :sup:`12` + x\ :sup:`5` + 1)
Initial value     0xFFFF
Input             Word bits 63 to 16, bit 63 first
Reflection        None on input or output
Final XOR         None
Check value       0x29B1 for the ASCII bytes "123456789"
================  =========================================

The CRC over 48 zero bits is 0x0E10. ``lps_pkg::lps_crc16`` implements it.

4.2 Ingress word
----------------

The ingress word is sent by the line card of port *p* in every slot. Its
fields are listed in the following table.

=======  ============  ==================================================================
Bits     Field         Meaning
=======  ============  ==================================================================
63:56    seq           Grant sequence of the grant word processed in the same slot
55:54    arr_count     Number of arrival records, 0 to 2. The value 3 is a range error.
53:48    arr0.output   Output of the first arrival
47:46    arr0.class    Class of the first arrival
45:40    arr1.output   Output of the second arrival
39:38    arr1.class    Class of the second arrival
37:29    snap_count    Occupancy of VOQ (seq[7:2], seq[1:0]), saturating at 511
28:26    status        Bit k set when grant word seq - k was applied
25:18    egress_fc     CIOQ2: cumulative freed count of class seq[1:0], modulo 256.
                       IQ64: bit 18 is XOFF, bits 25:19 are zero.
17       egress_empty  CIOQ2: egress buffer of class seq[1:0] is empty. IQ64: zero.
16       marker_echo   Set only in the reply to a good marker word
15:0     crc           CRC-16 over bits 63:16
=======  ============  ==================================================================

An arrival record whose index is not below ``arr_count`` must be zero. The
snapshot counts the VOQ after the grant word of the same slot was applied and
before this word's arrivals. The snapshot rotates over all 256 VOQs of the
input once every 256 slots because it is indexed by ``seq``.

4.3 Grant word
--------------

A grant word departs on every port in every slot from slot 1 on, with or
without grants. Its fields are listed in the following table.

=======  ============  =============================================
Bits     Field         Meaning
=======  ============  =============================================
63:56    seq           Slot number of departure, modulo 256
55       marker        Bring-up marker
54       a.valid       Grant A present
53:48    a.output      Output of grant A
47:46    a.class       Class of grant A
45       b.valid       Grant B present (CIOQ2 only, zero in IQ64)
44:39    b.output      Output of grant B
38:37    b.class       Class of grant B
36:16    reserved      Zero
15:0     crc           CRC-16 over bits 63:16
=======  ============  =============================================

Grant A comes from engine A and its cell uses crossbar sub-slot 0. Grant B
comes from engine B and uses sub-slot 1.

4.4 Worked examples
-------------------

The following words are correct, CRC included, and are used by the unit test
of the CRC function.

==================  ===========================================================
Word                Content
==================  ===========================================================
2A857FC0F400D3F4    Ingress: seq 0x2A, two arrivals (output 5 class 1, output
                    63 class 3), snapshot 7, status 101b
6400000004018B4C    Ingress: seq 0x64, no arrivals, status 001b, marker echo
FF40003FFC04B47B    Ingress: seq 0xFF, one arrival (output 0 class 0),
                    snapshot 511, status 111b, XOFF set
2A4540000000E1B9    Grant: seq 0x2A, grant A to output 5 class 1
6480000000007579    Grant: seq 0x64, marker, no grants
0000000000000E10    Grant: seq 0x00, no grants
817FE00000006305    Grant: seq 0x81, A to output 63 class 3, B to output 0
                    class 0
==================  ===========================================================

4.5 Crossbar configuration
--------------------------

``xbar_cfg[e][o]`` holds the input whose cell is switched to output *o* in
sub-slot *e* of the current slot, and its valid bit. The configuration of
slot *s* is that of matching m\ :sub:`s-L-R` (m\ :sup:`B` for *e* = 1). It is
all invalid when that matching precedes slot 0 or was empty for *o*.

5. Line Card Behaviour
======================

The block assumes the line card behaviour below. The testbench line card
implements it exactly.

1. In every slot the card receives one grant word. A word with a bad CRC is
   not applied and its position is reported as missed.
2. A good word with the marker bit locks the card: its ingress sequence
   number becomes the marker word's ``seq``, and the ingress word of that slot
   carries ``marker_echo``. After lock the card's sequence advances by one
   per slot, whether the grant word was good or not.
3. Each valid grant of a good word takes one cell from the VOQ and sends it
   to the crossbar with ingress word *q*. An empty VOQ sends a null cell
   (phantom grant).
4. Status bit k of the ingress word tells whether grant word ``seq - k`` was
   applied. Before lock, and for positions before the lock, the bits are
   zero.
5. A cell enters the VOQ when its arrival record is sent. At most two records
   are sent per word, and further arrivals wait at the card.
6. A card that loses lock, or restarts its sequence numbers other than on a
   marker, sends no ingress word for at least 256 slots, so that the block
   takes the link down (section 6.4) and locks it again with a marker.

6. Link Bring-up and Alignment
==============================

6.1 Link states
---------------

Every port has the link state machine of the following table. The state is
updated once per slot from the word sampled in that slot.

=============  ===============================================================
State          Behaviour
=============  ===============================================================
LINK_DOWN      Hold for 64 slots after core reset, a link down or an RTT
               error, then go to LINK_TRAIN. Held while the port's
               force-down control is set or a change of *R* is pending.
LINK_TRAIN     Count consecutive good words. A good word here has a valid
               bit, a good CRC, no range error and a ``seq`` one above the
               previous good word (any ``seq`` for the first). When the count
               reaches the up threshold, request a marker and go to
               LINK_MARKER. An up threshold of 0 acts as 1.
LINK_MARKER    The grant word of the next slot carries the marker. Wait for a
               word with a good CRC, ``marker_echo`` set and ``seq`` equal to
               the marker's sequence number. Other words are ignored. If no
               echo arrives within 128 slots of the marker's departure, send
               the marker again.
LINK_UP        The port takes part in matching. Every slot's word is checked.
LINK_RTT_ERR   Entered when the measured *r* is out of range. Behaves as
               LINK_DOWN.
=============  ===============================================================

The hold is exact. After core reset the port is in LINK_DOWN for slots 0 to
63, and the word of slot 64 is the first one counted in LINK_TRAIN. A link
that goes down on the word of slot *s* counts from the word of slot *s* + 65.
A word in LINK_TRAIN that is good apart from its ``seq`` restarts the count
at 1. The marker requested by the word of slot *a* departs in slot *a* + 1. An
echo is awaited up to slot *d*\ :sub:`m` + 127, and without one the marker
departs again in slot *d*\ :sub:`m` + 128. Setting force-down in LINK_TRAIN
or LINK_MARKER returns the port to LINK_DOWN without an event and restarts the
64-slot hold. Once the hold is over, the first word counted in LINK_TRAIN is
that of the slot after the first slot whose update sees force-down clear.

6.2 RTT measurement
-------------------

The marker departs in slot *d*\ :sub:`m` with sequence number
*q*\ :sub:`m` = *d*\ :sub:`m` mod 256. The echo is sampled in slot
*a*\ :sub:`e`. The port's RTT is *r* = *a*\ :sub:`e` - *d*\ :sub:`m`. Only the
echo is used, so a stale word that happens to carry *q*\ :sub:`m` cannot be
taken for the reply.

If *R* - 63 <= *r* <= *R*, the delay *d* = *R* - *r* is set and the port goes
to LINK_UP in the slot of the echo. Otherwise the port goes to LINK_RTT_ERR
and the RTT error event is raised. An echo word with a range error (its
``marker_echo`` bit aside) is ignored like any other word.

The echo word is the first good word of LINK_UP. Its operations are enqueued,
it resolves position *q*\ :sub:`m`, and it sets XOFF. From then on the
ingress word sampled in slot *a* must carry ``seq`` = (*a* - *r*) mod 256.

6.3 Word checks in LINK_UP
--------------------------

A word is good when all of the following hold, and bad otherwise:

- ``rx_valid`` is high in phase 0.
- The CRC matches.
- No range error: ``arr_count`` is not 3, an unused arrival record is zero,
  an arrival names an output below *P* and a class below *C*,
  ``marker_echo`` is zero, and in IQ64 bits 25:19 and 17 are zero.
- ``seq`` equals the expected value.

A bad word is dropped entirely and counted: a CRC error first, then a range
error, then a sequence error. A slot without a valid word is counted as a
sequence error.

Status bits are not range checked. A word with the expected ``seq`` reports
only positions that have departed, and bits for positions before the marker
of the current bring-up are ignored.

6.4 Link down
-------------

In LINK_UP the link goes down when the number of bad words reaches the down
threshold within the down window. The bad-word count starts at the first bad
word and is cleared *W* slots later, where *W* is the down window. A down
threshold of 0 acts as 1. A down window of 0 clears the count before every
word, so the link goes down only when the down threshold is 0 or 1. A count
that is running when the down window is written is cleared *W* slots after
its first bad word, with the *W* in effect at that word. The new *W* applies
to counts that start after the write.

The link is also forced down, whatever the thresholds, when the oldest
unresolved ring position reaches an age of 120 slots (section 7.3), and when
its force-down control is set. A forced down is counted separately.

When a link goes down in slot *s*:

- Its input is masked from the requests of m\ :sub:`s` on, and its output
  too.
- Its operation queue is emptied, and its bank is cleared at the start of
  the operation window of slot *s*. Validation of m\ :sub:`s` therefore drops
  every pair of that input, and in CIOQ2 so does the validation of
  m\ :sup:`B`\ :sub:`s-1`.
- Grant records of that port still in the delay line are cancelled. A grant
  word built while the port is not in LINK_UP carries no grants. The crossbar
  configuration of a cancelled grant is not cancelled. It is driven in slot
  *m* + *L* + *R* of its matching m without a cell.
- CIOQ2: the bank is swept for grants still unresolved, and each VOQ found
  starts an audit of its output and class (section 10.3).
- Bring-up starts no earlier than 64 slots later, and only positions from the
  new marker on are resolved.

6.5 Alignment
-------------

*R* is written in the CTRL register, from 1 to 64. A write of CTRL whose R
field is 0 or above 64 completes with ``pslverr`` and leaves the whole
register unchanged. A new value is applied
only when no port has been in LINK_UP for 64 + *L* + 64 consecutive slots, so
that no cell granted under the old value is still on its way to the
crossbar. Until then the change is pending, every port is held in LINK_DOWN,
and CTRL.r_pending reads 1. The new *R* is applied in the first slot that
meets the rule, with the slots counted from core reset or from the last port
leaving LINK_UP. CTRL.r_pending reads 0 from that slot, and the word of the
next slot is the first counted in LINK_TRAIN. A write of the *R* in use makes
no change pending and cancels a pending one.

lps_align writes the grant records of every matching into a delay line of 64
rows once per slot and reads each port's records at its own delay. It also
writes each matching's crossbar configuration into a line of 128 rows and
reads it *R* + *L* slots after the matching.

7. VOQ Image
============

7.1 Entries and operations
--------------------------

Every input has one bank of 256 entries, one per (output, class). In a
configuration with fewer than 64 ports the entries of outputs at or above *P*
read as zero. An entry
holds the image count *I* and the in-flight count *N*, both 9 bits. The
nonempty bit (*I* >= 1) and the at-least-two bit (*I* >= 2) of every VOQ are
held in flops. The nonempty bit equals *I* >= 1 at every request sampling
and every validation, and the at-least-two bit equals *I* >= 2 at every
validation. In the cycle after a commit the at-least-two bit can still show
the count before the commit, until the commit's own read-modify-write
refreshes it. The operations are listed in the following table.

===========================  ==================================================
Operation                    Effect
===========================  ==================================================
Arrival                      *I* = min(*I* + 1, 511)
Commit                       *I* = *I* - 1, *N* = min(*N* + 1, 511)
Resolution, applied          *N* = max(*N* - 1, 0)
Resolution, missed           *N* = max(*N* - 1, 0), *I* = min(*I* + 1, 511)
Resolution, ambiguous        As applied, and reported to lps_credit
Snapshot *S* < 511           *I* = max(*S* - *N*, 0)
Snapshot *S* = 511           *I* = max(*I*, 511 - *N*)
Link down, core reset        *I* = *N* = 0 for the whole bank
===========================  ==================================================

A commit is validated against the nonempty bit, so *I* is at least 1 when it
is applied.

7.2 Operation queue and window
------------------------------

A good word in LINK_UP produces operations in this order:

1. One resolution per position from the input's next unresolved position up
   to ``seq`` (section 7.3).
2. One snapshot of VOQ (``seq[7:2]``, ``seq[1:0]``) with ``snap_count``.
3. One arrival per record, arr0 first.

The operations enter the input's queue in the slot the word is sampled. In
every slot the operation window serves up to 6 operations of each input in
queue order, of which at most 4 are resolutions of positions. In CIOQ2 a
position takes two of the 6 operations because it holds two grants, so at
most 3 positions are resolved per window. The two operations of a position
count one at a time against the split of the window at engine B's commit. A
position can also span two windows: grant A is served by the last operation
of one window and grant B by the first operation of the next.
The queue holds 8 words. A good word that finds it full is dropped as a range error.

In the absence of lost words a word produces at most four operations, so all
of them take effect in the window of the slot in which it was sampled.

The window of slot *s* lies between the request sampling of m\ :sub:`s` and
its validation. Every bit and count changed by an operation served in that
window is visible to the validation of m\ :sub:`s` and to the requests of
m\ :sub:`s+1`. The nonempty and at-least-two bits change only when an
operation updates *I*. A queued arrival therefore never sets a bit before its
count exists.

In CIOQ2 the window is split at engine B's commit. The first 3 operations are
served before it (phases 4 to 6) and the rest after it (phases 0 to 2 of the
next slot).

7.3 History ring and resolution
-------------------------------

When a grant word departs on port *p*, its grants are written to position
``seq mod 128`` of input *p*'s ring, an empty entry included. Resolution of
position *x* reads that entry. For each valid grant (output *o*, class *c*):

- Position *x* within ``seq - 2`` to ``seq``: status bit ``seq - x`` set
  resolves it as applied, clear as missed.
- An older position was never reported because three or more consecutive
  words were lost. It resolves as applied and ambiguous. This keeps the image
  exact because the snapshot counts every cell that stayed in its VOQ.

The first position that no accepted word has yet covered is *x*. The echo
word covers *q*\ :sub:`m` and every accepted word covers the positions up to
its ``seq``. The age of the oldest unresolved position in slot *s* is
(*s* - *x*) mod 256, evaluated after the word of slot *s*. The link is forced
down when this age is from 120 to 127. Larger values mean that no position is
unresolved (255 at *r* = 0).
A position is rewritten 128 slots after it was written, so a link whose
oldest unresolved position reaches age 120 is forced down.

7.4 Suspect inputs
------------------

A dropped word or a slot without a word marks the input suspect until 256
consecutive good words have arrived, which is one full snapshot rotation.
Suspect is a status flag. Only words checked in LINK_UP set or clear it. A
link down and the other states leave the flag and its count of good words
unchanged. Snapshots of a suspect input are applied as soon as their
positions are resolved, as for every input.

8. Matching
===========

8.1 Eligibility and class selection
-----------------------------------

Class *c* of pair (*i*, *o*) is eligible when all of the following hold at
request sampling:

- The VOQ is nonempty.
- The global enable is set.
- Ports *i* and *o* are in LINK_UP and enabled.
- IQ64: output *o* has XOFF clear. CIOQ2: (*o*, *c*) has a credit and is not
  in an audit.

Every output *o* keeps a deficit counter *D*\ [*o*][*c*] of 4 bits and a
quantum *Q*\ [*o*][*c*] for each weighted class *c* from 1 to *C* - 1. In
CIOQ2 each engine has its own set of deficit counters, and the requests and
charges of an engine use only its own set. The quanta are common. The pair
presents exactly one class:

1. Class 0 when it is eligible.
2. Otherwise the lowest eligible weighted class with *D* > 0.
3. Otherwise the lowest eligible weighted class.

The pair requests when any class is eligible. A request of class 0 is in tier
0, every other in tier 1.

8.2 First-iteration matrix
--------------------------

The first iteration uses a reduced matrix. The second and third use the full
one. A request of pair (*i*, *o*) is kept in the first iteration when:

- it is in tier 0, or
- input *i* presents no class-0 request to any output, and either its class
  has *D* > 0 or no request at *o* from an input without class-0 requests
  presents a weighted class with *D* > 0.

8.3 Iterations
--------------

Each iteration has a grant step and an accept step. Only inputs and outputs
that are unmatched after the previous iterations take part.

Grant
    Every output looks at the requests from unmatched inputs. If any is in
    tier 0 it chooses among tier 0 only. It grants the first requesting input
    at or after its grant pointer *g*\ [*o*], counting upward modulo *P*.

Accept
    Every input looks at the grants it received. If any is in tier 0 it
    chooses among tier 0 only. It accepts the first granting output at or
    after its accept pointer *a*\ [*i*], counting upward modulo *P*.

Every matching m\ :sub:`s` whose index *s* is a multiple of *P* / 2 is a
diagonal matching with *k* = (*s* / (*P* / 2)) mod *P*. In CIOQ2 this holds
for m\ :sup:`A`\ :sub:`s` and m\ :sup:`B`\ :sub:`s` alike, although
m\ :sup:`B`\ :sub:`s` samples in slot *s* + 1. In its first iteration the
grant arbiter of output *o* starts at input (*o* - *k*) mod *P* and the accept
arbiter of input *i* starts at output (*i* + *k*) mod *P*. Its second and
third iterations use the pointers as usual. In CIOQ2 each engine has its own
grant and accept pointers.

8.4 Validation, commit and pointers
-----------------------------------

After the third iteration every accepted pair (*i*, *o*) of class *c* is
validated against the nonempty bit of VOQ (*i*, *o*, *c*) after the operation
window (section 7.2), and in CIOQ2 against the credit of (*o*, *c*) after the
other engine's most recent commit. A pair that fails is dropped, and its
input and output stay unmatched in this matching.

For every validated pair:

- The VOQ is committed (section 7.1).
- If the pair was accepted in the first iteration and the matching is not
  diagonal, *g*\ [*o*] = (*i* + 1) mod *P* and *a*\ [*i*] = (*o* + 1) mod *P*.
- For a weighted class, *D*\ [*o*][*c*] of the committing engine is
  decremented unless it is 0.

After the charges, an output at which every weighted class that was eligible
at the sampling of this matching has *D* = 0 is refilled: *D*\ [*o*][*c*] =
*Q*\ [*o*][*c*] for every weighted class, in the set of the committing
engine. An output with no eligible weighted class is refilled too. Pointers and deficits are 0 after core reset.

8.5 Service bound
-----------------

A VOQ meets the premise in a slot when its class comes first, in the order of
section 8.1, among the classes pending at its input and at its output. In
CIOQ2 the order is taken with the deficits of each engine, and the premise
holds only when it holds for both. A VOQ that meets the premise in every slot of an interval of 4,096 slots is granted
within it. A pair (*i*, *i* + *k*) is the mutual first choice of the first
iteration in every diagonal matching with that *k*, so the diagonal rule
alone grants it within *P* x *P* / 2 slots (2,048 at 64 ports, 8 at 4 ports),
unless its VOQ or its credit is found empty at the validation of that
matching (section 8.4). The bound proved formally at 4 ports and 2 classes
is 16 matchings, with one engine and with two. With two engines the
matchings of A and B are counted together in the order of their validations,
and the premise must hold at every request sampling of either engine from the
sampling of the first matching to the validation of the last.

9. Order of Effects
===================

9.1 IQ64
--------

The reference model steps through a slot *s* in the following order. The
order is exactly that of the hardware.

1. Sample the ingress words of slot *s*. Update every link state machine,
   XOFF, the events and the marker requests. Enqueue the operations.
2. Sample the requests of m\ :sub:`s` from the image after step 5 of slot
   *s* - 1, the link states, enables and XOFF after step 1, and the deficits
   and pointers after step 5 of slot *s* - 1.
3. Run the three iterations of m\ :sub:`s`.
4. Serve the operation window of slot *s*, bank clears of links that went
   down in step 1 included.
5. Validate and commit m\ :sub:`s`. Update pointers and deficits.
6. Write the grant records of m\ :sub:`s` and its crossbar configuration.
7. Build the grant word of slot *s* + 1 for every port: the marker if one was
   requested in step 1, and the records of m\ :sub:`s-1-d` if the port is in
   LINK_UP after step 1. Write them to the ring before any resolution of
   slot *s* + 1.
8. Drive the crossbar configuration of slot *s* + 1, that of
   m\ :sub:`s+1-L-R`.

9.2 CIOQ2
---------

CIOQ2 adds engine B between the two halves of the window:

1. As IQ64 step 1.
2. Sample m\ :sup:`A`\ :sub:`s` after the commits of m\ :sup:`A`\ :sub:`s-1`
   and m\ :sup:`B`\ :sub:`s-2`. Then start the audits found by bank sweeps
   in slot *s* - 1 (section 10.3), and add the credit returns of slot
   *s* - 1 (section 10.2).
3. First half of the window of slot *s*, bank clears of links that went
   down in step 1 included.
4. Validate and commit m\ :sup:`B`\ :sub:`s-1` against the image and credits
   after step 3.
5. Sample m\ :sup:`B`\ :sub:`s` after the commits of m\ :sup:`B`\ :sub:`s-1`
   and m\ :sup:`A`\ :sub:`s-1`.
6. Second half of the window of slot *s*.
7. Validate and commit m\ :sup:`A`\ :sub:`s` against the image and credits
   after step 6, which include m\ :sup:`B`\ :sub:`s-1`.
8. As IQ64 steps 6 to 8, with grant B and sub-slot 1 taken from
   m\ :sup:`B`.

Each engine's requests therefore see its own previous matching and the other
engine's matching before that, and each commit is validated against the other
engine's most recent matching.

10. Egress Flow Control
=======================

10.1 IQ64 XOFF
--------------

Output *o* has an XOFF bit taken from bit 18 of the last good word of port
*o*. It is cleared when the link goes down. XOFF masks every request to the
output. It is not checked at validation.

10.2 CIOQ2 credits
------------------

Each (output, class) has a credit counter from 0 to the credit capacity
(128 after reset). A validated grant consumes one credit at commit. Credits
return in four ways:

- the increase of the cumulative ``egress_fc`` count of a good word over the
  last value seen for that class,
- a grant resolved as missed,
- a committed grant cancelled before departure because its input went down,
- the end of an audit.

A null cell that crosses the crossbar holds the credit of its grant like a
cell. The egress counts it as freed when it arrives, so the credit returns
with the next ``egress_fc`` of its class.

A validated grant consumes its credit in the commit cycle of its engine, so
engine B validates against credits that include engine A's consume of the
same slot. The first three kinds of return are gathered per slot. The
returns of slot *s* are the ``egress_fc`` increases of the words sampled in
slot *s*, the missed resolutions served in the operation window of slot *s*
and the records cancelled in slot *s*. A record of a port that is down is
cancelled in the slot in which its grant word would have been built, so the
records left in the delay line by a link down in slot *s* are cancelled over
slots *s* to *s* + *d*. The returns are summed per (output, class) and added
in one step in phase 5 of slot *s* + 1, after engine A has sampled
m\ :sup:`A`\ :sub:`s+1` and before engine B validates
m\ :sup:`B`\ :sub:`s`. A sum for a class that is in an audit at the add is
discarded. A sum that would take the counter above the capacity sets it to
the capacity and counts one CREDIT error at the output's port, which never
happens while credits are conserved. A sum of zero is not added. An audit
start and an audit end write the counter at once (0 and the capacity).

CREDIT_CFG is common to all outputs. It must be written only while no port
is in LINK_UP and no record is left in the delay lines, that is, 64 slots or
more after the last port left LINK_UP or before the first bring-up after core
reset. A write changes only the capacity. A counter above the new capacity
keeps its value until the next audit start or end of its class, and every
class of an output is audited when the output's link comes up.

10.3 Audits
-----------

An audit of (*o*, *c*) masks the class, sets its credit to 0 and takes the
baseline of ``egress_fc`` from every good word for that class while the
audit lasts, the word that ends it included, without adding a delta. The
capacity written at the end therefore already counts every cell freed up to
that word, and the next word adds only what was freed after it. The audit
ends when the class has been masked for at least 2 x 64 + *L* slots and a
later word reports the class empty. The credit is then set to the capacity.
A start during an audit restarts it.

An audit starts in three cases:

- for every class of an output when the output's link comes up, including
  the first bring-up after core reset, in step 1 of that slot (section 9), so
  the audit masks m\ :sup:`A`\ :sub:`s` on,
- for one class when a grant of that class to that output resolves as
  ambiguous, when the resolution is served in the operation window, so every
  later validation and request sampling sees it,
- for one class when the bank sweep of an input that went down finds a VOQ
  of that output and class with *N* > 0.

The sweep reads the cleared bank of an input that goes down in slot *s*, one
row per cycle, from phase 4 of slot *s* to phase 3 of slot *s* + 16. Row *r*
holds the VOQs of output *r* div 2 and classes 2 (*r* mod 2) and
2 (*r* mod 2) + 1. The row read in phase *p* of slot *t* is
(8 *t* + *p*) mod 128, so row *r* is read in slot *s* + (*j* + 4) div 8 with
*j* = (*r* - 8 (*s* mod 16) - 4) mod 128. The entries it reads are as left
by the operation window of slot *s* - 1, without the commit of
m\ :sup:`A`\ :sub:`s-1`, whose grants are cancelled anyway. An audit found
in a row read in slot *t* starts in phase 5 of slot *t* + 1, before the credit
returns of slot *t* are added. *N* > 0 covers every grant that departed and
was not resolved, and also grants still in the delay line, which are
cancelled, so the sweep can start an audit that was not needed. The sweep of
a core reset starts no audit. While a bank is swept, the image read port
returns *I* = *N* = 0 for that input.

11. Errors
==========

The events of every port are counted in saturating 16-bit counters. They are
listed in the following table.

==============  =============================================================
Event           Cause
==============  =============================================================
CRC             Word with a bad CRC
RANGE           Range error, or a word dropped on a full operation queue
SEQ             Unexpected ``seq`` in LINK_UP, or no valid word in LINK_UP
LINK_DOWN       Link left LINK_UP
MISSED          Grant resolved as missed, one count per grant of a position
AMBIGUOUS       Grant resolved as ambiguous, one count per grant of a position
FORCED_DOWN     Link forced down by the ring age or the force-down control
RTT_ERR         Measured RTT out of range
CREDIT          CIOQ2: credit returns above the capacity at this output
==============  =============================================================

CRC, RANGE and SEQ count only words checked in LINK_UP. A forced down counts
in both LINK_DOWN and FORCED_DOWN and sets IRQ_STATUS bits 0 and 1. A down
for a pending *R* counts in LINK_DOWN only and sets bit 0.

A lost arrival leaves its VOQ undercounted until a snapshot of that VOQ
arrives in a good word, which delays the cell but never loses it. A link that
keeps losing the word that carries that snapshot, below the down threshold,
delays the cell for as long as the losses last. A phantom grant makes the line card send
a null cell.

12. Resets
==========

The registers live in the core domain and are reset by the core reset
(section 2.2). The APB port holds the access state machine, which is reset by
``presetn``, and the request to the core, which is clocked by ``pclk`` and
reset by the core reset. An
APB reset therefore never disturbs a request that the core is carrying out.

12.1 APB access timing
----------------------

An edge count in this section starts at the first edge after the change it
refers to. A count from the release of the core reset starts after the
``clk`` edge that starts phase 0 of slot 0, and a count from its fall starts
after the fall of ``rst_n``. A change within the setup time of an edge, or a reset released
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
Core seen up               Fifth edge after the core reset is released
                           (section 12.2)
Previous acknowledge low   Third edge after the core lowers the acknowledge of
                           the previous access
Request side free          Third edge after the request side is free. Applies
                           only to the first access after an APB reset
                           (section 12.3).
=========================  ======================================================

An access to a global register that is taken at edge *S* runs as given in
the following table. A read of a port register also waits for phase 4 of a
slot in the core (section 14.4).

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

A core reset alone clears every link state, image, ring, credit, deficit,
arbiter pointer, counter and register, and restarts the slot counter. While
the core reset is low, from the fall of ``rst_n`` until the start of phase 0
of slot 0, ``tx_valid``, ``slot_start`` and every ``xbar_cfg`` valid bit are
low and ``rx_word`` is ignored. The crossbar delay line is lost, so the cells of
grants that departed before the reset find no configuration and are dropped
at the crossbar. The line cards keep every other cell, and the snapshots
restore the image after bring-up.

The APB port sees the core reset through synchronizers. It treats the core as
in reset from the third ``pclk`` edge after the core reset falls to the fourth
``pclk`` edge after the core reset rises. An access that the port has not taken
when one of these edges samples it completes with ``pslverr`` at the next
edge. An access that is waiting for the core at the third edge after the fall
completes with ``pslverr`` at the fourth, unless the core has answered it
before. The core reset clears the request of such an access, so a write is
never carried out after the release, even when the core reset is shorter
than the wait. An access whose setup phase is sampled after the fourth edge
after the release completes normally.

12.3 APB reset
--------------

An APB reset alone returns the access state machine to idle and leaves the
core scheduling with its current registers. While ``presetn`` is low
``pready`` is low and no access is accepted. An access that ``presetn``
ends before it completes is either carried out in full by the core or
dropped, and is never carried out in part. The outcome is given in the
following table, where *S* is the edge at which the port took the access. A
read has no effect in either case.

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
after the change. ``irq`` is low while ``presetn`` is low and shows the level
of the core again on the second ``pclk`` edge after ``presetn`` is released.

13. Contention
==============

The outcome where requests meet on one resource is given in the following
table.

======================================  =======================================
Meeting                                 Outcome
======================================  =======================================
Commit and word operations on one VOQ   Window operations first, then the
in one slot                             commit, as in section 9
Two arrivals to one VOQ in one word     Both counted, in record order
Resolution and snapshot of one VOQ      Resolution first (word order)
Two engines on one VOQ                  The later commit is validated after
                                        the earlier one and sees its effect
Two engines on one credit               As for one VOQ
Link down and commit on one input       The commit of the matching validated
                                        in the same slot goes first, then the
                                        bank clear
APB read of a counter against an        The read returns the value before or
increment                               after the increment (order free)
APB read of IRQ_STATUS, CTRL or         The read returns the value before or
IMG_DATA against a change               after the change (order free)
APB read of a port register against     The read is taken in phase 4 of a
traffic                                 slot (section 14.4)
APB write of a control against          The cycle in which the control takes
matching                                effect is free. In CIOQ2 it can take
                                        effect between the sampling of
                                        m\ :sup:`A`\ :sub:`s` and that of
                                        m\ :sup:`B`\ :sub:`s`. LINK_CFG, R and
                                        the force-down bit reach the link
                                        state machines one ``clk`` cycle
                                        after the register changes
Image read port against bank traffic    The read uses a spare bank cycle and
                                        returns the count after some complete
                                        operation (order free)
======================================  =======================================

14. Register Map
================

14.1 Registers
--------------

The APB data bus is 32 bits. Addresses are byte addresses and every register
is word aligned. An unmapped address answers with ``pslverr``. The map is
given in the following table.

=================  ============  ====  =================================================
Address            Register      Type  Fields
=================  ============  ====  =================================================
0x0000             BUILD_ID      RO    31:24 identifier, 23:20 major version,
                                       19:16 minor version, 15:8 engines, 7:0 ports
0x0004             CTRL          RW    0 enable, 14:8 R (reset 64), 16 r_pending (RO)
0x0008             LINK_CFG      RW    7:0 up threshold (8), 15:8 down threshold (4),
                                       23:16 down window (32)
0x000C             CREDIT_CFG    RW    7:0 credit capacity (128)
0x0010             IRQ_STATUS    W1C   0 link down, 1 forced down, 2 RTT error
0x0014             IRQ_ENABLE    RW    Same bits as IRQ_STATUS
0x0018             IMG_SEL       RW    5:0 input, 15:8 VOQ {output, class}.
                                       A write starts a read.
0x001C             IMG_DATA      RO    8:0 I, 24:16 N, 31 valid
0x0020             SLOT          RO    15:0 slot number
0x1000 + 64p       PORT_CTRL     RW    0 enable (1), 1 force down (0)
0x1004 + 64p       PORT_STATUS   RO    2:0 link state, 3 suspect, 4 XOFF,
                                       11:8 audit (zero in IQ64), 22:16 r, 29:24 delay
0x1008 + 64p       QUANTUM       RW    3:0 class 1, 7:4 class 2, 11:8 class 3 (1 each)
0x100C + 64p       CREDIT        RO    8 bits per class, class 0 in 7:0 (zero in IQ64)
0x1010 + 64p       CNT_CRC       WC    15:0 count
0x1014 + 64p       CNT_RANGE     WC    15:0 count
0x1018 + 64p       CNT_SEQ       WC    15:0 count
0x101C + 64p       CNT_LINKDOWN  WC    15:0 count
0x1020 + 64p       CNT_MISSED    WC    15:0 count
0x1024 + 64p       CNT_AMBIG     WC    15:0 count
0x1028 + 64p       CNT_FORCED    WC    15:0 count
0x102C + 64p       CNT_RTTERR    WC    15:0 count
0x1030 + 64p       CNT_CREDIT    WC    15:0 count (zero in IQ64)
=================  ============  ====  =================================================

Reserved bits read as zero, and fields without a stated reset value reset to
zero. An address whose bits 1:0 are not zero is unmapped, and so are the
registers of ports at or above *P*. Bit *k* of the audit field is set while
class *k* of the port's output is in an audit (section 10.3). The r field
holds the RTT measured at the last echo, out of range included, and the delay
field the delay of the last bring-up that reached LINK_UP. Both keep their
values after the link leaves LINK_UP and are 0 after core reset. In IQ64
CREDIT_CFG can be written and read back but has no effect. The R field of
CTRL reads back the value last written, also while the change is pending.
A link event found in step 1 of slot *s* sets its IRQ_STATUS bit from phase 3
of slot *s*, and a clear before phase 2 of slot *s* + 1 leaves the bit set.

14.2 Write strobes
------------------

Byte lane *k* holds bits 8\ *k* + 7 to 8\ *k* and is written only when
``pstrb[k]`` is high. Every writable field lies within one lane, except the
count of the WC counters, which spans lanes 0 and 1. A write with every
``pstrb`` bit low completes without error at a mapped address and has no
effect at all. It changes no field, clears no status bit or counter and
starts no image read. At an unmapped address it completes with ``pslverr``
like any other access.

The effect of a write with some lanes low depends on the register type, as
given in the following table.

=======  ============================  ================================================
Type     Registers                     Write with some lanes low
=======  ============================  ================================================
RW       CTRL, LINK_CFG, CREDIT_CFG,   A field takes the written value when its lane
         IRQ_ENABLE, PORT_CTRL and     is written and keeps its value otherwise. The
         QUANTUM                       R field of CTRL is range checked only when
                                       ``pstrb[1]`` is high.
W1C      IRQ_STATUS                    Bits are cleared only when ``pstrb[0]`` is high.
WC       CNT_CRC to CNT_CREDIT         The whole counter is cleared, whatever the
                                       data, when ``pstrb[0]`` or ``pstrb[1]`` is
                                       high. Otherwise it is left counting. A read
                                       never clears a counter.
RO       BUILD_ID, IMG_DATA, SLOT,     No effect and no error, whatever the strobes.
         PORT_STATUS, CREDIT and
         CTRL.r_pending
RW       IMG_SEL                       The input follows lane 0 and the VOQ follows
                                       lane 1. A read of the selection after the
                                       write starts when ``pstrb[0]`` or ``pstrb[1]``
                                       is high. Otherwise no read starts and IMG_DATA
                                       is unchanged.
=======  ============================  ================================================

14.3 Image read port
--------------------

A write of IMG_SEL that starts a read clears IMG_DATA.valid before the write
completes. IMG_DATA then reads valid 0 until the read has completed, and
valid 1 with *I* and *N* of the selected VOQ afterwards, until the next read
starts. While valid is 0, *I* and *N* keep the counts of the previous read
(0 after core reset). The read waits for a cycle in which the input's bank
serves neither a window operation nor a commit, so it is delayed while the
input has a backlog of operations (section 7.2). Only one read is outstanding
at the image. A read started while
another is in flight waits for it, and the data of the earlier read is
discarded.

A selection is out of range when its input is at or above *P*, its output is
at or above *P* or its class is at or above *C*. It is written to IMG_SEL
without error and reads back as written. Its read completes like any other
with valid 1 and *I* = *N* = 0.

14.4 Read timing of port registers
----------------------------------

A read of a port register (address 0x1000 and above) is taken in phase 4 of
a slot, the phase in which engine A samples its requests. The core waits for
that phase, which adds up to eight ``clk`` cycles to the access. The slot *s*
of the read is one whose phase-4 cycle lies entirely after the ``pclk`` edge
that samples the setup phase of the access and before the ``pclk`` edge that
samples ``pready`` high. Writes of port registers do not wait.

The values taken in slot *s* relate to the order of effects of section 9 as
given in the following table.

=========================  ====================================================
Register                   Value read in slot *s*
=========================  ====================================================
PORT_STATUS, CREDIT        After step 1 of slot *s*. In CIOQ2 these are the
                           credits and audits that the request sampling of
                           m\ :sup:`A`\ :sub:`s` sees in step 2 of section
                           9.2, before that step starts the sweep audits and
                           adds the credit returns.
CNT_CRC to CNT_CREDIT      The count in phase 4 of slot *s*, with or without
                           an increment of the same slot (section 13)
PORT_CTRL, QUANTUM         The value last written
=========================  ====================================================

14.5 Build identification
-------------------------

BUILD_ID identifies the release and the configuration. Its fields are listed
in the following table.

=====  ==============  ==========================================================
Bits   Field           Value
=====  ==============  ==========================================================
31:24  identifier      0x4C
23:20  major version   1
19:16  minor version   0
15:8   engines         *E*, 1 in IQ64 and 2 in CIOQ2
7:0    ports           *P* as two decimal digits, 0x64 for 64 ports
=====  ==============  ==========================================================

Release 1.0 therefore reads as given in the following table.

=============  ===========
Build          BUILD_ID
=============  ===========
IQ64           0x4C100164
CIOQ2          0x4C100264
iq8            0x4C100108
cioq8          0x4C100208
=============  ===========
