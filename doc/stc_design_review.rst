.. ===========================================================================
.. stc_design_review.rst : self-test controller review findings and tests
.. ===========================================================================

###########################
Astoria-STC design review
###########################

.. sectnum::

Findings
========

The self-test controller plan was reviewed before design work by a reviewer
who had no part in it, working concrete cases through it against the start,
done and pass rules of the memory BIST and the logic BIST. Every finding was
fixed in the plan and in the Astoria-STC interface specification, and each
row names the tests or runs that would fail if the fault came back.

Test names are those printed by ``make test``. Each top-level test runs in
the simulator (``stc.top.NAME``) and under Verilator (``stc.vtop.NAME``), and
the tables give the simulator's names. Every top-level test compares every
output pin in every cycle with the reference model, and the model checks the
length of every schedule it runs against the schedule-length formula.

The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - SR1
     - Software has started memory BIST cluster 0 over its own registers.
       A field step names the cluster and raises its start, the busy engine
       ignores it, and because ``done`` is already low the start is taken as
       accepted at once. The software run's PASS is then recorded for a
       step that tested nothing. With TIMEOUT 1 on an engine whose ``done``
       was left high by its last run, that level cleared the hung flag while
       the timed-out run went on.
     - high
     - A ``done`` seen low at the start edge is a run only while the port
       has never seen ``done`` high since reset. Otherwise it gives BUSY,
       which fails the step. With ``done`` high at the start edge the run
       is accepted only if ``done`` is seen low at the end of the accept
       window. HUNG clears only on a seen rise of ``done``. A step whose
       timeout is below ACCEPT + G is refused (cause SHORT). Software never
       starts an engine that a schedule names, and restores a memory BIST's
       power-on configuration before the engine is used again.
     - stc.top.sr1_busy_own_run, stc.top.outcome_busy (BUSY, no PASS
       taken), stc.top.sr1_stale_timeout (HUNG held until the engine's own
       done), stc.top.sr1_accept_window, stc.top.sr1_engine_reset,
       stc.top.refusal_causes (cause SHORT), and the random tests, whose
       engines run runs of their own
   * - SR2
     - A field schedule ends and ``sys_hold_req`` falls. The system drops
       its acknowledge, but the synchronizer still shows it high for two
       cycles. A timer request at PERIOD 1, or a START right after the end,
       raised the request again, the stale acknowledge counted as a grant,
       and the memory BIST overwrote the capture buffers in mid-frame.
     - high
     - ``sys_hold_req`` rises only at an edge at which the acknowledge is
       seen low, and the grant is the first acknowledge seen high after
       that edge.
     - stc.top.hold_stale_ack (acknowledge falling 30 cycles after the
       request), stc.top.timer_period_one (a request at every edge), the
       random tests, and ``a_req_after_ack_low`` and
       ``a_field_start_after_grant`` of the pin checker in every top-level
       test
   * - SR3
     - A non-critical stop-on-fail step fails ahead of a critical step, or
       ABORT ends the power-on schedule after its first step. The critical
       steps read NOT_RUN, ``fault_crit`` stays low and ``sys_release``
       rises, so the safety manager sees a quiet boot whose critical tests
       never ran.
     - high
     - A critical step of the range left NOT_RUN by stop-on-fail or ABORT
       sets ``fault_crit`` at the schedule's end.
     - stc.top.sof_stop, stc.top.por_sof_fail, stc.top.abort_power_on,
       stc.top.abort_hold_wait, and the random tests
   * - SR4
     - An engine on another clock raises ``done`` and ``pass`` together.
       They cross separate synchronizers, ``done`` resolves a cycle ahead
       of ``pass``, and a good run reads FAIL. An engine at 12 MHz misses a
       start low of four cycles between two steps and refuses the second
       start.
     - high
     - ``pass`` is sampled one cycle after ``done`` is first seen high. G is
       a row constant of at least SLOWEST + 2 and ACCEPT at least LATENCY +
       3, both checked at elaboration.
     - stc.top.outcome_pass_late (``pass`` one cycle after ``done``,
       both values), stc.top.sr5_slow_engine (row SLOW, G 10, consecutive
       steps on the engine at one eighth of ``clk``), and the random tests,
       stc.top.random_slow_1 among them
   * - SR5
     - Step 0 names engine E and step 1 names E and F. E's start fell a
       cycle after its outcome and the next step could start three cycles
       later, so a per-port gap counter held E back. The starts of step 1
       did not rise together, E's watchdog lost a cycle, and the step
       overhead depended on which engines two steps share, so model and
       design disagreed.
     - medium
     - A start falls at the edge at which its outcome is decided, and every
       start of the next step rises exactly G cycles after the last outcome
       of the step. The low time is asserted by a checker, not enforced by
       the port.
     - stc.top.sr5_shared_engine, stc.top.sr5_slow_engine, the model's
       step timing, start low time and schedule-length checks in every
       top-level test, and ``a_start_low_g``, ``a_starts_together`` and
       ``a_overhead_exact`` of the bound checkers

Decisions of the specification
==============================

Where the plan left a behaviour open, the specification decided it. Each
decision below prevents a failing case that the other reading allows, and
the rows are kept with the findings so that a later change of the
specification meets its case.

The decisions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case of the other reading
     - Severity
     - Decision
     - Test or run
   * - SR6
     - The system leaves ``sys_hold_ack`` high after a field schedule, for
       example with the acknowledge tied high on a board. A START is taken
       at edge a on row TEST. The request never rises, because it waits for
       the acknowledge to be seen low. With the hold wait counted from the
       request's rise, it never starts, so the schedule stays BUSY, every
       later START is ignored and every timer request is missed until an
       ABORT or a reset.
     - high
     - The hold wait is counted from the request edge a. At a + HOLD_WAIT
       the window is missed, NO_GRANT, MISSED and ``fault_noncrit`` set and
       BUSY clears.
     - stc.top.hold_stale_ack (acknowledge held 80 cycles, longer than
       the hold wait of 60), stc.top.hold_not_granted, and the random tests,
       whose system side holds the acknowledge high for many requests
   * - SR7
     - An engine whose last run passed refuses a start by lowering ``done``
       for two cycles. On row TEST (ACCEPT 8) the low is seen at s + 3 and
       s + 4 and the rise at s + 5. Taking any low seen in the accept window
       as acceptance would record the rise at s + 5 as the run's end and
       ``pass``, still high from the last run, as a PASS.
     - high
     - A run whose ``done`` was high at the start edge is accepted only if
       ``done`` is seen low at s + ACCEPT. Otherwise the outcome is REFUSED
       at that edge.
     - stc.top.outcome_refused_pulse, stc.top.sr1_accept_window (done
       seen low at s + ACCEPT and one edge too late), and the random tests
   * - SR8
     - A run's ``done`` rise is first seen exactly at the watchdog edge
       s + T. The outcome is TIMEOUT. Setting HUNG at every TIMEOUT would
       set it here, and HUNG clears only on a later seen rise. ``done``
       stays high until the engine's next run, which the block never starts
       while HUNG is set, so every later step naming the engine reads HUNG
       and fails until reset.
     - medium
     - HUNG is set at a TIMEOUT only if ``done`` is seen low at the timeout
       edge.
     - stc.top.timeout_edge (done seen high at s + T, and seen low
       there with a rise one edge later), stc.top.random_test_2,
       stc.top.random_test_3 and stc.top.random_wide_1
   * - SR9
     - ``por_go`` follows ``repair_done``, so the power-on request comes
       long after the first access edge r + 2. Boot code writes STEP 0 with
       ENGINES 0 before it. The power-on range is not checked, so step 0
       runs with no engine, ends a cycle after its start edge with PASS,
       and the two memory BIST clusters of the critical step are never
       tested while ``pass`` rises.
     - high
     - A setting write while RELEASED is clear gets ``pslverr`` and sets
       WRITE_LOCKED, so the power-on schedule always runs the row's values,
       which the row check has passed.
     - stc.top.start_before_release (a setting write before the
       release), stc.top.lock_writes (writes during the power-on
       schedule), stc.top.random_test_1, stc.top.random_wide_1 and
       stc.top.random_timer_1 (setting writes before a late ``por_go``)

Later findings
==============

The findings below are fixed in the specification, not in the plan. SR10
was worked out by reasoning on the synchronizers. No simulation can show it,
because the synchronizer models have a fixed latency of exactly two edges,
so the two pins of an engine are never seen a cycle apart. SR11 followed
from the earlier rule for a refused request.

The later findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - SR10
     - The engine rules let ``pass`` become valid one cycle after ``done``
       rose, whatever the engine's clock. An engine on an unrelated clock
       raises ``done`` just before edge k and ``pass`` one cycle later, just
       before edge k + 1. Each synchronizer may resolve a change close to an
       edge one edge late, so ``done`` can be seen from k + 2 while ``pass``
       is seen only from k + 4. ``pass`` is sampled at k + 3, and a good run
       reads FAIL. The one cycle that the block allows covers the skew of
       the synchronizers or the engine's delay, not both. The memory BIST
       and the logic BIST raise both pins at one edge and are not affected.
     - low
     - An engine on another clock must make ``pass`` valid no later than
       ``done``, so the block's one cycle covers the synchronizers alone. An
       engine on ``clk`` may still make ``pass`` valid up to one cycle after
       ``done`` rises.
     - Covered by the engine rule, and by stc.top.outcome_pass_late for the
       late ``pass`` of an engine on ``clk``. No simulation shows the skew
       of the synchronizers, because their models have a fixed latency.
   * - SR11
     - Software writes FIELD_FIRST above FIELD_LAST, or HOLD_WAIT 0, with
       PERIODIC set, and then LOCK. Every timer request is refused by the
       range check, which set only DONE, REFUSED, CAUSE and END. Neither
       fault output rose and MISSED did not count, so the safety manager saw
       no sign that the field tests had stopped until the next reset.
     - medium
     - A refused field request sets ``fault_noncrit`` at its request edge,
       as a missed window does. A CLEAR at that edge leaves it set.
     - stc.top.refusal_causes (every cause, and a CLEAR in the refused
       START's own write), stc.top.refusal_timer_locked (timer requests
       refused under LOCK with PERIODIC set, and a CLEAR at a request edge),
       and stc.top.timer_meets_write and stc.top.shift_limit, whose refused
       requests are compared on ``fault_noncrit`` in every cycle
