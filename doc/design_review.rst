========================
Lipsia-SCH Design Review
========================

1. Scope
========

The architecture was reviewed before design work by reviewers who had no part
in it and who were given only the requirements and the plan. Each finding
below was shown with a concrete failing case. A second reading of the plan
against the requirements added the cases of table 2. Cases found later, by a
reading of the landed RTL, by the protocol models (dv/protocol) and by the
unit tests, are listed in table 3. Every row
names the fix taken into the specification (doc/interface.rst) and the test
or run that covers it. Cases whose names end in ``_p8`` and ``_c8`` run on
the 8-port IQ64 and CIOQ2 test builds. A row whose test does not exist or
does not pass says so.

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
       output 0 and a class-0 request to output 1. Input 1 always accepts class 0,
       so output 0's pointer never moves and input 2's weighted VOQ to output 0
       starves.
     - High
     - An input that presents a class-0 request takes part in the first
       iteration with its class-0 requests only (section 8.2).
     - Cases ``frozen_pointer`` and ``frozen_pointer_c8``, the unit sequence
       ``frozen-pointer-kestrel`` of ``test-unit-match``, and the service-bound
       proof at 4 ports and 2 classes (``make formal``, one and two engines).
   * - 2
     - Sixty class-1 inputs and four class-2 inputs at one output with quanta
       1 and 3 share it 60:4 instead of 1:3, because deficits only chose a class
       within one pair.
     - Medium
     - In the first iteration a request of a class without deficit is dropped
       while another requesting weighted class at that output has deficit (section
       8.2).
     - Case ``class_shares`` (3.000 against 3, equal to the model). On CIOQ2,
       where each engine keeps its own deficit counters (row 24),
       ``class_shares_c8`` measures 3.118, equal to the model.
   * - 3
     - A VOQ of 1,000 cells reports saturated snapshots of 255. With 65 grants
       in flight the image falls to 190, so the VOQ looks empty for part of every
       rotation and drains at about 87% of slot rate.
     - Medium
     - Snapshot and image counts are 9 bits, saturating at 511, and a saturated
       snapshot never lowers the image (section 7.1).
     - Case ``deep_voq_p8`` (1,000 grants in 1,000 consecutive matchings).
   * - 4
     - In CIOQ2 a word after a lost word needs nine bank operations against
       eight, so its snapshot found unresolved positions and was dropped. A VOQ whose
       only arrival was lost stayed wrong past 256 slots.
     - High
     - Word operations pass through a per-input queue in word order, commits
       bypass it, a snapshot is never dropped, and the window serves six operations
       per input and slot in both builds (section 7.2).
     - Cases ``lost_arrival_c8`` and ``lost_arrival_p8``, and the image pipeline
       model (``make model``).
   * - 5
     - One ring read per input and slot cannot keep up with a word that
       resolves three positions, so a backlog after a lost word never drains.
     - High
     - At least three ring reads per input and slot, two inputs per ring RAM
       (section 7.2 allows four resolutions per window).
     - Case ``two_lost_p8``, compared with the model in every slot.
   * - 6
     - A cable pulled in both directions delivers no words, so no bad word is
       seen, the link stays up and its ring positions are overwritten. A later
       catch-up resolves the wrong grants.
     - High
     - A slot without a valid word is a bad word, and a link whose oldest
       unresolved position reaches age 120 is forced down (sections 6.3, 6.4,
       7.3).
     - Case ``silent_link_p8`` (150 silent slots at the maximum down threshold,
       forced down by ring age) and the link receiver unit test
       (``test-unit-csr``).
   * - 7
     - A grant committed just before a link went down departed after bring-up.
       Its status drove *N* below zero against the cleared bank and hid four
       cells.
     - High
     - Records in the delay line are cancelled, departed grants become
       ambiguous, the bank is cleared, bring-up waits 64 slots and only positions
       from the marker on are resolved (section 6.4).
     - Case ``link_flap_p8`` (a grant committed in the slot before the down).
       In CIOQ2 the departed grants are audited through the bank sweep of row
       20.
   * - 8
     - After a core reset the first cumulative egress count was taken as a
       delta, giving 77 credits for 28 free places, and an unused class never
       received credit.
     - High
     - Every output bring-up, the first after core reset included, audits its
       classes with credit 0 and a baseline from the good counts (section 10.2).
     - Case ``core_reset_c8`` with the credit conservation check of every
       slot.
   * - 9
     - An audit ended on an empty flag read before the last granted cell had
       reached the egress, so the credit was set to 128 with a cell about to
       land.
     - High
     - An audit ends only after 2 x 64 + *L* masked slots and a later empty
       report (section 10.2).
     - Case ``audit_in_flight_c8``.
   * - 10
     - Masking, a 64-input round robin, the tier choice and the matched OR did
       not fit one 2.083 ns cycle as first drawn.
     - High
     - One arbiter per cycle, requests registered at sampling and masked by
       the pointers in the grant cycle, tier arbiters side by side.
     - ``make synth-slice``: the full grant and accept slice of 64 x 64 ports
       arrives in 1,327 ps against 2,083 ps at the slow corner before placement.
       ``make synth-iq64`` and ``make synth-cioq2`` give 223 ps and 12 ps of
       worst setup slack for the whole builds before placement, after every
       unit instance was given its own copy of the slot timer
       (syn/README.rst).
   * - 11
     - At R = 64 with an internal latency of at least one slot, a 64-row
       crossbar line returned the configuration 64 slots early.
     - High
     - The crossbar line has 128 rows and the internal latency is fixed at 2
       slots (sections 3.2 and 6.5).
     - Cases ``light_random`` (64 ports, delays 0 and 63 mixed at R = 64) and
       ``rtt64_all_p8``, which check every cell against its crossbar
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
       sent before the marker reached the card carries the marker's sequence number
       by chance, and *r* is measured 54 slots short.
     - High
     - Reserved bit 16 is the marker echo, set only in the reply to a good
       marker word. *r* is measured from the echo alone, and the marker is sent
       again after 128 slots without one (sections 4.2, 6.1, 6.2).
     - Case ``stale_marker``.
   * - 13
     - A class-0 cell on alternate slots at input 1 keeps both inputs matched
       in the first iteration, so output 2's pointer never moves and a weighted VOQ
       that meets the service premise is never served.
     - High
     - Every matching whose slot is a multiple of *P* / 2 starts its first
       iteration from a rotating diagonal without moving the pointers (section
       8.3).
     - Cases ``alternate_class0_p8`` (longest wait 12 slots, bound 4,096) and
       ``diagonal`` (longest wait 10 slots, bound 32 at 8 ports).
   * - 14
     - An arrival queued behind a catch-up set the nonempty bit before its
       count existed. The commit then wrapped the count to 511.
     - High
     - The bits change only when an operation updates *I*, and the window serves
       a fixed number of operations per slot in queue order (section 7.2).
     - Case ``twenty_lost_p8`` (the arrival is granted 6 slots after its word,
       no null cell).
   * - 15
     - *R* was changed ten slots after all ports went down while granted cells
       were still on their way, so they met the configuration of a later
       matching.
     - High
     - A new *R* is applied only after no port has been up for 130 slots. Until
       then it is pending, shown in CTRL, and every port is held down (section
       6.5).
     - Cases ``r_change_inflight_p8`` and ``r_change_idle_p8``.

4. Later Changes
================

The cases found after the first landing are listed in the following table.

.. list-table:: Later changes
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 16
     - Every credit counter was rewritten each cycle from one sum of a 64-input
       popcount of missed returns, cancelled records, the egress delta and the
       commit consume. It synthesized to about 356,000 gates and 55 levels.
     - High
     - Returns are gathered per slot through registered counts and added in one
       step in phase 5 of the next slot. Only the consume stays in the commit cycle
       (sections 9.2, 10.2).
     - Cases ``*_c8`` with the conservation check. ``make synth-credit_cioq2``
       times the CIOQ2 lps_credit alone on ASAP7 at 337,644 cells with 453 ps
       of setup slack at the slow corner before placement, with 625 ps of
       input delay on its ports.
   * - 17
     - An audit ended on a word whose egress count had risen since the
       baseline. The capacity written at the end already counted those cells and
       the next add counted them again.
     - High
     - The baseline follows every good word of the class during the audit, the
       ending word included (section 10.2).
     - Link protocol model (``make model``) and case
       ``audit_end_credit_c8``.
   * - 18
     - The word that carries a VOQ's snapshot is lost in every rotation, so a
       VOQ whose only arrival was lost is never granted while the link stays up.
     - Low
     - None in the design. Section 11 states that the cell is delayed for as
       long as the losses last.
     - Link protocol model and case ``snapshot_loss_rotation_p8``.
   * - 19
     - Engine B's validation missed a snapshot served in the first half of the
       window of the same slot and dropped a grant that the image allowed.
     - Medium
     - A validation sees the bits as refreshed by the bank write of the same
       cycle (section 7.1, image pipeline model).
     - Image pipeline model and case ``engine_b_window_bypass_c8``.
   * - 20
     - In CIOQ2 an input goes down with departed grants not yet resolved. The
       block starts no audit for them, so the credit of a grant whose word never
       reached the card is never returned.
     - High
     - The bank of the input is read row by row as it is cleared, in a row
       order common to all banks, and every VOQ with *N* > 0 starts an audit of
       its output and class (section 10.3). This also audits grants that are
       still in the delay line, which costs throughput but no credit.
     - Cases ``window_loss_c8``, ``sweep_lost_grant_c8``,
       ``sweep_overlap_c8`` and ``sweep_delay_line_c8``.
   * - 21
     - A CTRL write with R = 0 was stored, and every port was held down.
     - High
     - A CTRL write whose R field is 0 or above 64 completes with ``pslverr``
       and leaves the register unchanged (section 6.5).
     - Case ``ctrl_r_range_p8`` and the register unit test
       (``test-unit-csr``).
   * - 22
     - A select while ``presetn`` was low raised the request to the core, so a
       write was carried out during an APB reset.
     - Medium
     - No access starts before the first ``pclk`` edge after ``presetn`` is
       released (section 12).
     - Case ``apb_reset_p8`` and the register unit test at three clock
       ratios.
   * - 29
     - In CIOQ2 the last pick of an operation window falls in phase 0, so its
       resolution reaches lps_credit in phase 2, the cycle in which the engine
       B cancels are replayed. The replay overwrote the returns of every input,
       so a missed resolution served by the sixth window operation lost its
       credit for good.
     - High
     - The replay replaces the returns of inputs that carry a cancel only.
       Such an input is down with an empty queue and has no resolution. An
       assertion checks that no input has both in one cycle.
     - Cases ``hunt_catchup_missed_c8``, ``hunt_catchup_long_c8`` and
       ``hunt_catchup_credit_c8``, with the CREDIT register of every output
       compared with the model at the end of every cioq8 case.
   * - 30
     - LINK_CFG written while a bad-word count runs could clear the count at
       either the old or the new down window.
     - Low
     - The window in effect at the first bad word of the count applies
       (section 6.4).
     - Cases ``hunt_window_shrink_p8`` and ``hunt_link_cfg_edges_p8``.
   * - 31
     - The level of ``irq`` during an APB reset alone was not given.
     - Low
     - ``irq`` is synchronized into the ``pclk`` domain and is low while
       ``presetn`` is low (section 12).
     - Cases ``hunt_irq_apb_reset_p8`` and ``hunt_irq_apb_reset_c8``.

5. Review of the CIOQ2 Changes
==============================

The changes of rows 20 and 24 and the rule for CREDIT_CFG were reviewed in the
same way as the architecture, by a reviewer given only the requirements and
the specification. The findings are listed in the following table. Rows 25 to
28 are places where the text allowed two readings.

.. list-table:: Review of the CIOQ2 changes
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 23
     - CREDIT_CFG is common to all outputs. A write that lowers it while one
       output is in LINK_UP either leaves that output's counters above the new
       capacity for as long as the link stays up, or clips them and counts a
       CREDIT error with every cell accounted for.
     - Medium
     - CREDIT_CFG is written only while no port is in LINK_UP and no record is
       left in the delay lines. A write changes only the capacity, and the
       bring-up audits set every counter from it. A sum of zero is not added
       (section 10.2).
     - Case ``credit_capacity_c8``.
   * - 24
     - With one deficit counter per output and class charged by both engines,
       each engine sampled counters that the other had just charged, and quanta
       1 and 3 gave 1:2.48.
     - Medium
     - Each engine keeps its own deficit counters, and the quanta are common
       (sections 8.1 and 8.4). The service premise in CIOQ2 holds only when it
       holds for the counters of both engines (section 8.5).
     - Case ``class_shares_c8`` and the own testbench of lps_match
       (``test-unit-match``).
   * - 25
     - An input goes down in slot *s*. The pairs of that input in
       m\ :sup:`B`\ :sub:`s-1` could be read as committed before the bank clear
       and then cancelled, or as dropped.
     - Low
     - The queue is emptied and the bank cleared at the start of the window,
       before engine B validates, so the pairs are dropped (sections 6.4 and
       9.2).
     - Cases ``link_flap_p8`` and ``sweep_overlap_c8``, compared with the model
       in every slot.
   * - 26
     - The start points of bring-up audits and of audits from ambiguous
       resolutions were not stated, only that of sweep audits.
     - Low
     - Bring-up audits start in step 1 of the slot and mask
       m\ :sup:`A`\ :sub:`s`, and ambiguous audits start when the resolution is
       served (section 10.3).
     - Cases ``core_reset_c8`` and ``ambiguous_audit_c8``.
   * - 27
     - The image read port of an input whose bank is being swept could return
       the old counts or zero.
     - Low
     - It returns zero, and so does every read until the sweep after core reset
       has ended (section 10.3).
     - Case ``sweep_lost_grant_c8`` (a read during the sweep) and the VOQ image
       unit sequence ``reset-read-puffin``.
   * - 28
     - Grant and accept pointers could be read as shared by the engines.
     - Low
     - Each engine has its own pointers (section 8.3).
     - The own testbench of lps_match on both engines of cioq8.

