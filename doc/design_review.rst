=======================
Lipsia-SCH Design Review
=======================

1. Scope
========

The architecture was reviewed before design work by reviewers who had no part
in it and who were given only the requirements and the plan. Each finding
below was shown with a concrete failing case. A second reading of the plan
against the requirements added the cases of table 2. Every row names the fix
taken into the specification (doc/interface.rst) and the test or run that
covers it. A row whose test does not exist yet says so.

2. Findings
===========

The findings of the architecture review are listed in the following table.

.. list-table:: Architecture review
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Output 0 keeps granting input 1, which has a weighted request to
       output 0 and a class-0 request to output 1. Input 1 always accepts
       class 0, so output 0's pointer never moves and input 2's weighted VOQ
       to output 0 starves.
     - High
     - An input that presents a class-0 request takes part in the first
       iteration with its class-0 requests only (section 8.2).
     - Top-level case ``frozen_pointer`` (input 2 served within 8 slots).
       The service-bound proof at 4 ports is not written yet.
   * - 2
     - Sixty class-1 inputs and four class-2 inputs at one output with quanta
       1 and 3 share it 60:4 instead of 1:3, because deficits only chose a
       class within one pair.
     - Medium
     - In the first iteration a request of a class without deficit is dropped
       while another requesting weighted class at that output has deficit
       (section 8.2).
     - Top-level case ``class_shares`` (ratio 2.98 against 3, equal to the
       reference model).
   * - 3
     - A VOQ of 1,000 cells reports saturated snapshots of 255. With 65
       grants in flight the image falls to 190, so the VOQ looks empty for
       part of every rotation and drains at about 87% of slot rate.
     - Medium
     - Snapshot and image counts are 9 bits, saturating at 511, and a
       saturated snapshot never lowers the image (section 7.1).
     - Not written yet (deep VOQ drained on an idle switch).
   * - 4
     - In CIOQ2 a word after a lost word needs nine bank operations against
       eight, so its snapshot found unresolved positions and was dropped. A
       VOQ whose only arrival was lost stayed wrong past 256 slots.
     - High
     - Word operations pass through a per-input queue in word order, commits
       bypass it, and a snapshot is never dropped (section 7.2).
     - Not written yet (CIOQ2 lost-arrival case).
   * - 5
     - One ring read per input and slot cannot keep up with a word that
       resolves three positions, so a backlog after a lost word never drains.
     - High
     - At least three ring reads per input and slot, two inputs per ring RAM
       (section 7.2 allows four resolutions per window).
     - Not written yet (two consecutive lost words on a busy input).
   * - 6
     - A cable pulled in both directions delivers no words, so no bad word is
       seen, the link stays up and its ring positions are overwritten. A later
       catch-up resolves the wrong grants.
     - High
     - A slot without a valid word is a bad word, and a link whose oldest
       unresolved position reaches age 120 is forced down (sections 6.3, 6.4,
       7.3).
     - Partly. Top-level case ``link_faults`` stops one ingress link for 150
       slots at the default down threshold. The variant at the maximum down
       threshold is not written yet.
   * - 7
     - A grant committed just before a link went down departed after
       bring-up. Its status drove *N* below zero against the cleared bank and
       hid four cells.
     - High
     - Records in the delay line are cancelled, departed grants become
       ambiguous, the bank is cleared, bring-up waits 64 slots and only
       positions from the marker on are resolved (section 6.4).
     - Not written yet (link flap with a grant committed in the slot before
       the down).
   * - 8
     - After a core reset the first cumulative egress count was taken as a
       delta, giving 77 credits for 28 free places, and an unused class never
       received credit.
     - High
     - Every output bring-up, the first after core reset included, audits its
       classes with credit 0 and a baseline from the first good count
       (section 10.2).
     - Not written yet (CIOQ2 core reset in mid-traffic).
   * - 9
     - An audit ended on an empty flag read before the last granted cell had
       reached the egress, so the credit was set to 128 with a cell about to
       land.
     - High
     - An audit ends only after 2 x 64 + *L* masked slots and a later empty
       report (section 10.2).
     - Not written yet (audit with one grant in flight at RTT 64).
   * - 10
     - Masking, a 64-input round robin, the tier choice and the matched OR
       did not fit one 2.083 ns cycle as first drawn.
     - High
     - One arbiter per cycle, requests registered already masked by the
       pointers and split by tier, tier arbiters side by side.
     - Not run yet (slow-corner synthesis of one iteration slice, make
       synth).
   * - 11
     - At R = 64 with an internal latency of at least one slot, a 64-row
       crossbar line returned the configuration 64 slots early.
     - High
     - The crossbar line has 128 rows and the internal latency is fixed at
       2 slots (sections 3.2 and 6.5).
     - Top-level cases ``bringup`` and ``light_random``, which mix delays 0
       and 63 at R = 64 and check every cell against its crossbar
       configuration.

3. Second Reading
=================

The cases found in a second reading of the plan are listed in the following
table.

.. list-table:: Second reading
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 12
     - After a flap the card still numbers its words in the old way. A word
       sent before the marker reached the card carries the marker's sequence
       number by chance, and *r* is measured 54 slots short.
     - High
     - Reserved bit 16 is the marker echo, set only in the reply to a good
       marker word. *r* is measured from the echo alone, and the marker is
       sent again after 128 slots without one (sections 4.2, 6.1, 6.2).
     - Top-level case ``stale_marker``.
   * - 13
     - A class-0 cell on alternate slots at input 1 keeps both inputs matched
       in the first iteration, so output 2's pointer never moves and a
       weighted VOQ that meets the service premise is never served.
     - High
     - Every matching whose slot is a multiple of *P* / 2 starts its first
       iteration from a rotating diagonal without moving the pointers
       (section 8.3).
     - Top-level case ``diagonal``, a two-input pattern in which pointers
       alone never serve VOQ (0, 2) class 1. With the rule its longest wait is
       32 slots (bound 2,048). The exact pattern of the case, with class 0 on
       alternate slots, is not written yet.
   * - 14
     - An arrival queued behind a catch-up set the nonempty bit before its
       count existed. The commit then wrapped the count to 511.
     - High
     - The bits change only when an operation updates *I*, and the window
       serves a fixed number of operations per slot in queue order (section
       7.2), so the model can place every arrival.
     - Not written yet (twenty lost words followed by an arrival to an empty
       VOQ).
   * - 15
     - *R* was changed ten slots after all ports went down while granted
       cells were still on their way, so they met the configuration of a
       later matching.
     - High
     - A new *R* is applied only after no port has been up for 130 slots.
       Until then it is pending, shown in CTRL, and every port is held down
       (section 6.5).
     - The rule is built in lps_align and the reference model. The case of an
       R change right after all ports are forced down is not written yet.
