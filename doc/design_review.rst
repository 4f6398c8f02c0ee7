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
   * - 32
     - CIOQ2 with an input at *r* = 0 whose ring partner reads in phase 1,
       after its echo or while it clears a backlog of positions. The fixed
       turn gave phase 1 to the even input, so the first pick of the odd
       input slipped, its snapshot was served after engine B's commit and a
       grant B differed from section 9.2.
     - Medium
     - A ring read of the position of the current slot goes ahead of the
       turn. Two such reads name one row (section 7.3).
     - Cases ``ring_turn_bringup_c8``, ``ring_turn_backlog_c8`` and
       ``ring_turn_ports_c8``, unit sequences ``zero-rtt-echo-wren`` and
       ``zero-rtt-backlog-kestrel``, assertion ``a_ring_now_granted``.
   * - 33
     - ``presetn`` falling in the setup window of the ``pclk`` edge that
       starts an access. The request flop, reset by ``rst_n``, could capture
       1 while the held operands captured a mix of two accesses, so the core
       carried out an access that no master issued.
     - High
     - Each reset reaches the flops of the other reset domain only through
       ``lps_sync``. The request is raised from a synchronized APB request,
       and the held operands are loaded by a start that ``presetn`` can only
       lower (sections 2.2 and 12). The card's register block has the same
       fix.
     - The reset-domain check of ``make elab`` (``syn/rdc.tcl``), which
       reports 13 crossings per build on the previous register blocks. The
       register-block unit testbench drops ``presetn`` at four points of the
       cycle in which a write is taken. Cases ``apb_reset_p8``,
       ``apb_reset_c8``, ``hunt_apb_cut_*``, ``hunt_apb_carry_*`` and
       ``itm_apb_reset_*``.
   * - 34
     - ``rst_n`` falling in the setup window of a ``pclk`` edge while an
       access waits. ``pready``, ``pslverr`` and ``prdata`` were selected by
       flops cleared by ``rst_n`` and could resolve apart, giving ``pready``
       without ``pslverr`` and mixed read data.
     - High
     - The APB state machine sees the core reset and the acknowledge only
       through ``lps_sync``. The response registers carry no reset and are
       loaded by one state bit (section 12).
     - The reset-domain check of ``make elab``, the register-block unit
       testbench and cases ``core_reset``, ``core_reset_c8`` and
       ``hunt_reset_*``.
   * - 35
     - The release of ``rst_n`` and ``presetn`` was excluded from timing at
       every stage, although every flop of the core must leave reset in the
       same ``clk`` cycle (section 3.1).
     - Medium
     - Each reset port has the delays of a data port on its own clock, and
       recovery and removal are checked in synthesis and at both layout
       corners.
     - ``make synth`` and ``make pnr`` (``syn/README.rst``, sections 4.2, 6
       and 9.6). The full-size distribution is not laid out, see the known
       issues of the README.
   * - 36
     - ``pclk`` was timed at 100 MHz although it may be faster than
       ``clk``, ``irq`` was timed against ``clk`` and so not at all, and no
       path between the two clocks had a delay bound.
     - Medium
     - ``pclk`` is signed off at 500 MHz (section 2.2), ``irq`` is timed
       against ``pclk``, and every path between the clocks is bounded by one
       period of its capturing clock.
     - ``make pnr-csr_iq8`` and ``make synth`` (sections
       ``crossings`` and ``irq`` of their reports).
   * - 37
     - The release of ``rst_n`` reached every flop of a 64-port build
       through one tree from the port. With buffered lines of about 1 ps
       per um at WC and a die edge of about 730 um (IQ64) to 900 um
       (CIOQ2), that tree is estimated 0.3 to 0.5 ns longer than one
       ``clk`` cycle, so the units could leave reset in different cycles.
     - High
     - ``rst_n`` clears one root flop, which clears one copy per unit
       instance, and each copy resets its unit (``lps_reset``). Every unit
       leaves reset at the second ``clk`` edge after the release, which
       starts phase 0 of slot 0 (sections 2.2 and 3.1).
     - The ``stages`` line of the reset checks of ``make synth``, the
       layout probes of ``make pnr-grt-probes`` after global routing
       (``syn/README.rst``, section 9.9), and cases
       ``reset_release_p8``, ``reset_release_c8`` and
       ``sys_core_reset_cioq8``.
   * - 38
     - ``slot_start`` was formed from the phase alone, which is 0 while the
       core is in reset, so it was high in every cycle of the reset and in
       the two cycles between the release of ``rst_n`` and phase 0 of
       slot 0.
     - Medium
     - ``slot_start`` is low while the core reset is low (section 12.2).
     - The reset output check of the top-level and system testbenches,
       and the ``slot_start`` check of ``make gls-xcheck``.
   * - 39
     - The reset endpoints of the stages in the timing summaries counted
       the tied-off set pins of every reset flop.
     - Low
     - Pins on the net of a tie cell are left out of the endpoints.
     - The ``stages`` line of ``make synth`` and ``make pnr-grt-probes``.
   * - 40
     - The card's phase 0 is the cycle in which its own ``rst_n`` is
       released, while the scheduler's now comes two cycles after its
       ``rst_n``. A system that releases both in one cycle delivers grant
       words in card phase 2 unless its link adds six cycles.
     - Low
     - Section 3.1 of the card specification states the offset and how a
       card runs in the scheduler's phases.
     - The system testbench, which releases each card in phase 0 of a
       scheduler slot (cases ``sys_*``).
   * - 41
     - The reset-domain check of ``make elab`` follows a reset through any
       chain of reset flops, so a stage clocked by ``pclk`` or loading data
       other than 1 would pass it.
     - Low
     - None. The check is structural and looks only at reset domains. The
       two stages are one module (``lps_reset``). Its assertions compare
       the copies at every ``clk`` edge and check the order of the two
       stages, and ``make gls-reset`` checks the connections of the
       netlist.
     - Not covered by a check of its own.
   * - 42
     - A reset pulse between two ``pclk`` edges, of ``rst_n`` shorter than
       four ``clk`` cycles while a request waits for the core or of
       ``presetn`` shorter than a ``pclk`` cycle, failed assertions of
       ``lps_csr``. The outcome was as specified. Verilator tests
       ``disable iff`` only at the clock, so the attempts that spanned the
       pulse were not ended.
     - Low
     - The assertion blocks of ``lps_csr`` and ``lps_itm_csr`` hold each
       pulse in a flop until the next ``pclk`` edge and add it to every
       ``disable iff``. Section 2.2 states that neither reset pulse needs
       to span an edge of its clock.
     - Cases ``reset_width_*``.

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


6. Review of the Ingress Traffic Manager
========================================

The plan of the ingress traffic manager was reviewed before its design by a
reviewer who had no part in it and who was given the requirements and the
scheduler specification. The findings and the fix taken into
doc/itm_interface.rst are listed in the following table. Cases whose names
end in ``_p8`` and ``_c8`` run on the itm_iq8 and itm_cioq8 test
configurations, and every case compares the card with its reference model in
every slot. The cover points named in the rows are those of ``make
coverage-itm`` (dv/coverage/README.rst, section 7), hit on both test
configurations unless a row says otherwise.

.. list-table:: Review of the ingress traffic manager
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - 64-byte packets at 148.8 Mpps spread over 256 VOQs give each VOQ one
       packet every 103 slots. Most packets closed a cell of 68 used bytes at
       their end, demand reached about 1.8 cells per slot against one, and the
       input was held back with the DRAM nearly empty.
     - High
     - Every early close, at a packet end or by the flush sweep, takes a token
       from a close-rate bucket. Without a token the cell stays open (section
       5.4).
     - Cases ``itm_all_voq_line_p8`` and ``itm_all_voq_line_c8`` (input never
       held back, 0.66 cells written per slot against a target of at most
       one), and ``itm_close_settings_*``, ``itm_bucket_write_p8`` and
       ``itm_bucket_traffic_*`` for the bucket settings, with every close
       compared with the model. Cover points ``c_bucket_empty_end`` and
       ``c_bucket_empty_sweep``.
   * - 2
     - The grant PCS re-locked one slot late, so the word with seq *q* was
       processed while the card counted *q* + 1. Its cells met another
       matching's crossbar configuration, and every word still looked good.
     - High
     - After lock a word whose seq differs from the receive count is a
       sequence error, and a run of them drops lock and withholds the ingress
       words for 256 slots (section 9.1). The cable RTT plus *D* must leave
       one slot of margin to *R* (section 3.2).
     - Cases ``itm_grant_slip_p8`` and ``itm_grant_slip_c8`` (a slip in
       mid-traffic: lock lost, link down and up again, no cell on another
       configuration, no packet lost) and ``itm_grant_slip_tight_*`` (no margin:
       the link stays down with rising RTT errors). The Murphi model
       ``itm_link.m`` (``make model``), whose counterexample without margin gave
       the rule of section 3.2. Cover points ``c_lock_lost``,
       ``c_withhold_end`` and ``c_lock_after_loss``.
   * - 3
     - Page 812 had held cells of VOQ (3,0) and was given to VOQ (7,1). A
       write of a (7,1) cell failed, the DRAM kept the old cell with its good
       header CRC, and a (3,0) cell left on a grant to output 7.
     - High
     - A landed header must also carry the VOQ's output and class and its
       next expected cell sequence. A mismatch is a read error, and the cell
       departs as a null cell (section 8.3).
     - Cases ``itm_dram_errors_p8`` and ``itm_dram_errors_c8``, with 2% of the
       writes failing on the 64-page test configuration, so failed writes land
       on reused pages. The testbench checks the output and class of every
       cell header. ``itm_dram_rewrite_*`` fails one write in fifty over a
       location that still holds a good cell of the run (24 such writes on
       itm_iq8, 20 of them over a cell of another VOQ) and requires a null
       cell for each.
       Cover point ``c_null_read_error``.
   * - 4
     - One write held for 6 slots released five more responses back to back.
       The snapshot of VOQ (5,2) counted four cells whose records were sent in
       the next two words, so the scheduler's image stayed four high and four
       phantom grants followed.
     - Medium
     - A cell is announced, counted in the occupancy and fetchable only when
       its record is sent (section 6.2).
     - Every case compares each snapshot with the model, and the testbench
       compares it with the announced cells less the departed ones. Cases
       ``itm_write_limit_*`` hold write responses for 48 to 64 cycles with
       dead cycles on ``b``, so that ``wbuf_cells`` writes are open and the
       responses are released in bursts. Cover points ``c_writes_at_limit``
       and ``c_record_queue_full``.
   * - 5
     - Two departures per slot from one backlogged VOQ need eight 512-bit read
       beats in eight cycles, so any refresh made the read queue grow for the
       whole drain and grants were answered late.
     - Medium
     - ITM-CIOQ2 moves a cell in two 1,024-bit beats, and the specification
       states the bandwidth and latency the memory must give (section 7).
     - Cases ``itm_drain_c8`` and ``itm_drain_c2`` (at least 1.96 cells per
       slot from DRAM, no late or phantom null cell). Cover point
       ``c_two_cells_one_slot`` (itm_cioq8).
   * - 6
     - Free space was counted in cells while pages are taken 16 cells at a
       time and partly used tail pages were not counted, so a low reserve let a
       close find no page.
     - Medium
     - Free space is counted in pages, tail pages count as taken, and every
       page a packet can need is reserved at its start beat (section 5.2).
     - Cases ``itm_admission_*`` (105 and 68 admission drops at a full
       16-page region) and ``itm_flood_p8`` (183 admission drops at a full
       64-page region). ``itm_flood_c8`` drains two cells per slot and makes
       no admission drop, and neither flood case has a target on drops.
       ``itm_tail_pages_*`` floods a region of 35 pages, so that every VOQ
       holds a partly used tail page in at least one slot while packets are
       still admitted and dropped (784 and 787 admission drops).

6.1 Later findings
------------------

Cases found after the review, by the protocol model of the card link, by a
reading of the landed RTL against the specification and by the unit and
top-level tests, are listed in the following table.

.. list-table:: Later findings of the ingress traffic manager
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 7
     - With the cable RTT plus *D* equal to *R*, a one-slot slip of the grant
       link made the measured RTT *R* + 1, and every later bring-up of the port
       ended in an RTT error.
     - Medium
     - The cable RTT plus *D* must be at most *R* - 1 (section 3.2).
     - ``itm_link.m`` and the cases ``itm_grant_slip_tight_*``.
   * - 8
     - An end-of-packet early close looked only at the VOQ's cells already in
       the queue manager, so a cell closed early while the VOQ's previous full
       cell still waited in the packer for the write buffer.
     - High
     - A cell waiting in the packer counts as a cell the VOQ holds (section
       5.3).
     - The early close check of the pack unit testbench, which fails a close
       made before the VOQ's previous cell was handed over, in every sequence
       (``max-length-osprey`` among them), and the cases
       ``itm_uniform95_mix_*`` and ``itm_backpressure_*``. Cover point
       ``c_end_behind_pending_close``.
   * - 9
     - The admission of a packet waited for the previous packet's end to be
       packed, so behind a full write buffer the decision and its counter came
       many slots after the start beat, and packets of three or more beats at
       full beat rate left the packer idle one cycle in four.
     - Medium
     - The admission is decided one cycle after the start beat, and a start
       beat is taken only when every beat of the packet before it has been
       packed (sections 5.1 and 14.2).
     - Cases ``itm_flood_*`` and ``itm_lock_loss_*``, whose reads of
       CNT_PKT_ACCEPTED during traffic are judged against a verdict at most
       four cycles after the start beat, and the hold-back cases
       ``itm_holdback_*``, which require the input never to be held back
       with room in the write buffer.
   * - 10
     - With DRAM_PAGES not above the number of VOQs, every page could be a
       partly used tail page of an empty VOQ, and every packet was dropped for
       good, because each admitted packet reserves at least one page.
     - Low
     - DRAM_PAGES must be at least *V* + ADM_RESERVE + 3 (section 6.1).
     - Cases ``itm_tail_pages_*`` run at the least setting, 35 pages for 32
       VOQs, and admit packets while every VOQ holds a tail page. No case
       shows the failure below the rule. The cases ``itm_admission_*`` run
       below it, with 16 pages where 32 VOQs and an ADM_RESERVE of 2 need 37,
       but with three VOQs in use, so they do not reach the failing case.
   * - 11
     - FLUSH_TIMEOUT within 32 slots of 65,535 let the 16-bit age of an open
       cell wrap between two sweep visits, so the cell was never queued for a
       close.
     - Low
     - Open cells are stamped with 17 bits, so their age cannot wrap before
       the longest timeout is reached, and a cell open longer than
       FLUSH_TIMEOUT closes within the timeout plus 32 slots and the wait for
       tokens (section 5.4).
     - Cases ``itm_flush_max_*``, with FLUSH_TIMEOUT 65,535 and one VOQ whose
       last cell can close only by the flush sweep.
   * - 12
     - The read-error interrupt was raised at the error response, so a header
       that failed its checks after a good response raised none.
     - Low
     - The bit is set when a null cell departs for a read error (section 13).
     - Cases ``itm_dram_errors_*``, with IRQ_ENABLE 7, IRQ_STATUS read
       during traffic and compared after the drain. Their failed writes give
       reads with a good response and a header that fails the checks, which
       is the failing case.
