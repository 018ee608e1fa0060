.. ===========================================================================
.. stc_test_plan.rst : Astoria-STC testbench, tests, cover points and proofs
.. ===========================================================================

#########################
Astoria-STC test plan
#########################

.. sectnum::

.. contents::
   :local:
   :depth: 1

Verification
============

The self-test controller is verified against one reference model, the
Python package ``dv/stc/model/stcmodel``, written from the Astoria-STC
interface specification alone. The model is a cycle model of the whole
block and of the behavioural engines and system that the testbench attaches
to it. Every top-level test is a scenario from which the model writes the
stimulus and the value of every output pin in every cycle. The testbench
``tb_stc`` drives ``ast_stc`` at the configuration row that the test names,
runs the engines and the system side as the case programs them, and
compares every output pin in every cycle, and every APB read, with the
model. A cycle watchdog ends a run that passes its last stimulus cycle by
more than a set margin. The testbench prints ``TEST PASSED`` only if it
reached the end of the case and found no mismatch.

Every top-level test runs in the simulator, from a random two-state initial
state of the design's registers, and under Verilator, from Verilator's own
random initial state with one build per row. Test names are those printed
by ``make test``: ``stc.top.NAME`` in the simulator and ``stc.vtop.NAME``
under Verilator. The tables below give the simulator's names.

The model checks its own rules as it runs. It checks every schedule it runs
against the schedule-length formula of the specification, and a scenario
whose expected outcome differs from the model's fails to generate. The
model has its own pytest suite (``stc.model.pytest``), which also checks the
formula on random step tables and engine times.

The bound checkers of ``dv/stc/sva`` run in every top-level test and in
the system test, which drives Astoria-MBIST and Astoria-LBIST from the
block through their own pins. The proofs of ``dv/formal/stc_*`` run in
``make formal``.

Testbench
=========

The testbench ``tb_stc`` instantiates ``ast_stc`` at the row given by its
parameter CONFIG and NE behavioural engines (``tb_stc_engine``), one on
each engine's ``eng_start``, ``eng_done`` and ``eng_pass`` pins. The
engines have a reset of their own (``erst`` in the case), so that a test can
reset the block with or without its engines. ``sys_hold_ack`` is driven by
the case.

Inputs of cycle t are driven at the falling edge inside cycle t, and the
outputs are compared one time unit later. A reset asserted in cycle t
therefore shows in the outputs of cycle t. In a random start state the
reset synchronizer's output can already be low, and then the units'
asynchronous resets see no falling edge, so the clock gives one edge
before cycle 1 with ``rst_n`` at its cycle 1 level.

Every cycle the testbench compares ``eng_start``, ``sys_release``,
``sys_hold_req``, ``done``, ``pass``, ``fault_crit``, ``fault_noncrit``,
``irq`` and ``pready`` with the model. It also compares the engines' own
``eng_done`` and ``eng_pass``, so that a testbench engine and the model's
engine that took different programs are caught at once. In the access
cycle of a read it compares ``prdata`` and ``pslverr``, in that of a write
``pslverr``, and ``prdata`` must be 0 in every other cycle.

Engines and system
------------------

An engine takes one program at every start rise that finds it idle. The
model numbers the rises of each engine from time 0, and a queued program
names the rise that it serves. Every other rise takes the engine's default
program. An engine clock edge is every DIV-th edge of ``clk`` at a given
phase, and the engine can sample ``start`` through one or two flops of its
own clock.

====  =====================================================================
Kind  Behaviour of a program
====  =====================================================================
A     accepted: ``done`` falls LAT engine edges after the edge that sees
      the rise, rises RUN engine edges later with ``pass``. With LATE set,
      ``pass`` shows the other value for the first engine cycle after the
      ``done`` rise.
R     refused: ``done`` stays high
P     refused by a low pulse: ``done`` falls after LAT engine edges for
      WIDTH engine edges
====  =====================================================================

A run of the engine's own (``own`` in the case) starts at the engine's next
edge if it is idle then, as a run started by software over the engine's
own registers would. An engine hangs when its RUN is longer than the
step's timeout, and its late ``done`` then ends the run.

The system side is the model's system model, or levels set by the case. The
system model raises the acknowledge a set number of cycles after it sees
the request rise, or never, drops it a set number of cycles after the
request falls, and can drop it early, a set number of cycles after the
grant.

Case files
==========

The model writes three text files into the test's build folder when the
test runs. Numbers are decimal except where marked hex. Cycle t is the clock
period that ends at rising edge t, and the first rising edge of the run is
edge 1.

stim.txt
--------

One command per line, ``<cycle> <command> <arguments>``, in cycle order. An
input set for cycle t is driven from the falling edge inside cycle t and
holds until changed.

=================================================  ======================================
Command                                            Meaning
=================================================  ======================================
``rst <level>``                                    ``rst_n``
``erst <level>``                                   the engines' reset
``por <level>``                                    ``por_go``
``ack <level>``                                    ``sys_hold_ack``
``own <engine> <run> <pass>``                      a run of the engine's own
``apbw <addr hex> <data hex> <strb> <pslverr>``    APB write whose access edge is
                                                   <cycle>, set up in the cycle before
``apbr <addr hex> <data hex> <pslverr>``           APB read, ``prdata`` and ``pslverr``
                                                   checked at the access edge
``end``                                            last cycle of the test
=================================================  ======================================

Access edges of two APB commands are at least two cycles apart. ``pprot``
takes a changing value, because the block ignores it.

engines.txt
-----------

::

   setup <engine> <div> <phase> <esync> <kind> <lat> <run> <pass> <late> <width>
   prog  <engine> <rise> <kind> <lat> <run> <pass> <late> <width>

The setup line gives the engine's clock, its start sampling and its default
program. A prog line gives the program of one numbered start rise.

expect.txt
----------

One line for cycle 1 and one for every cycle in which an output changes::

   <cycle> <eng_start hex> <eng_done hex> <eng_pass hex> <sys_release>
           <sys_hold_req> <done> <pass> <fault_crit> <fault_noncrit> <irq>
           <pready>

The testbench compares the outputs of every cycle with the latest line at or
before it.

Reference model
===============

The model in ``dv/stc/model`` is a cycle model of the block, its engine
ports and synchronizers, the behavioural engines and the system.
``gen_case.py --test NAME --config ROW --out DIR`` writes the case files of
a scenario, and the rows are read from the committed configuration include.
A scenario fails to generate when a check of its own fails, for example an
outcome or a result that differs from the one the scenario was written for.

Every schedule that the model runs is checked as it ends. Each step must
start at go + G or at o_k + G of the step before, its last outcome must be
decided at s + D_k with D_k computed from the outcome kinds and the ``done``
pins, and it must end at o_k + 1. A schedule whose steps all ran must end
at go + sum of (G + D_k) + 1. A schedule that breaks one of these stops the
case, so every top-level test checks the schedule-length formula on every
schedule that it runs.

Top-level tests
===============

The tests of ``dv/stc/tb/tests.mk`` are these. Each starts with a reset,
and most run the power-on schedule with passing engines before their own
content.

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Test
     - Row
     - Content
   * - por_prod, por_minimal, por_wide, por_test, por_slow, por_timer
     - each
     - power-on schedule with passing engines, its length against the
       formula, ``sys_release`` at its end
   * - outcome_fail
     - TEST
     - FAIL on a critical and a non-critical step, ``fault_crit`` and
       ``fault_noncrit``
   * - outcome_refused_high, outcome_refused_pulse
     - TEST
     - REFUSED by ``done`` kept high and by a short low pulse
   * - outcome_busy
     - TEST
     - BUSY for an engine in a run of its own
   * - outcome_timeout
     - TEST
     - TIMEOUT, HUNG until the late ``done``
   * - outcome_pass_late
     - TEST
     - ``pass`` resolving one cycle after ``done``, high and low
   * - timeout_edge
     - TEST
     - rule 5 outcomes at s + T - 1 and s + T, ``done`` seen high at
       s + T (no HUNG) and seen low there (HUNG, cleared an edge later)
   * - hung_later_step, hung_read
     - TEST
     - HUNG in a later step without a start, cleared by the late
       ``done``, read back in HUNG
   * - sr1_stale_timeout, sr1_busy_own_run, sr1_engine_reset,
       sr1_accept_window
     - TEST
     - stale ``done`` levels, a run the block did not start, an engine
       reset alone, ``done`` seen low exactly at and one edge after the end
       of the accept window
   * - sof_stop, sof_noncrit_left, por_sof_fail
     - TEST
     - stop-on-fail in field and power-on schedules, critical steps left
       NOT_RUN
   * - sr5_shared_engine, sr5_slow_engine
     - TEST, SLOW
     - consecutive steps sharing an engine, the engine at one eighth of
       ``clk`` with G 10
   * - abort_hold_wait, abort_before_first_step, abort_start_edge,
       abort_between_steps, abort_end_edge, abort_running,
       abort_power_on, abort_collide
     - TEST
     - ABORT in every phase of a schedule, of the power-on schedule, while
       idle and together with START
   * - start_keyed, start_before_release, start_while_busy
     - TEST
     - keyed and unkeyed START, START before ``sys_release`` and while
       BUSY
   * - refusal_causes
     - TEST
     - causes RANGE, NO_ENGINE, SHORT and NO_WAIT, the lowest of several,
       ``fault_noncrit`` at every refusal and kept by a CLEAR in the refused
       START's own write
   * - refusal_timer_locked
     - TEST
     - a bad range under LOCK with PERIODIC set, every timer request
       refused with ``fault_noncrit`` and no MISSED, and a CLEAR at a
       request edge that leaves the fault set
   * - hold_not_granted, hold_stale_ack, hold_ack_drop
     - TEST
     - missed window, grant at a + HOLD_WAIT and one edge later, a stale
       acknowledge, an acknowledge dropped in a schedule
   * - timer_period_one, timer_period_large, timer_while_busy,
       timer_meets_write, start_meets_timer
     - TEST
     - the period timer at PERIOD 1 and large, requests while BUSY, a
       setting write and a START at a timer request
   * - clear_meets_fault, irq_enables
     - TEST
     - CLEAR at the edge of a fault, a flag and a missed window, and
       ``irq`` against its enables
   * - counts_saturate, missed_meets_timer
     - TEST
     - MISSED stopping at 0xFFFF, and a missed window at the edge of a
       timer request that is not taken
   * - access_map, shift_limit, lock_writes, reads_during_schedule
     - TEST
     - register map and ``pslverr`` rules, SHIFT above 20, LOCK and
       refused writes, reads in every phase
   * - reset_phases, reset_engine_running, por_go_timing
     - TEST
     - reset in every phase with an access at the first access edge, a
       reset that leaves an engine running, ``por_go`` timing
   * - wide_outcomes
     - WIDE
     - every outcome in one step of sixteen engines
   * - prod_field
     - PROD
     - a field schedule on the production row, SHIFT 10
   * - abort_at_grant, abort_at_hold_end, abort_at_request
     - TEST
     - ABORT at the grant edge, at a + HOLD_WAIT without a grant, and at the
       request edge
   * - stop_period_one, stop_locked, stop_with_start, stop_idle
     - TEST
     - STOP while BUSY at PERIOD 1, while LOCKED, with START in one write
       and at a taken timer request, and while idle
   * - stop_before_release
     - TIMER
     - STOP before ``sys_release`` with PERIODIC set from reset
   * - timer_from_reset
     - TIMER
     - requests at r + 1 + n x PERIOD from the reset release, missed
       before ``sys_release``
   * - minimal_field
     - MINIMAL
     - field schedules of the one-engine row passing, failing and timing
       out

Random tests
============

The random tests of ``dv/stc/tb/tests_random.mk`` use the same model,
testbench and case files as the directed tests. Each draws its actions from
a fixed seed until its budget of cycles is used, then waits for the block to
be idle and reads every register. Every pin is compared in every cycle, and
the model checks every schedule that runs its steps against the
schedule-length formula.

=================  =======  ======  =====================================
Test               Row      Cycles  Seed, row feature
=================  =======  ======  =====================================
random_test_1      TEST     60,000  1
random_test_2      TEST     60,000  2
random_test_3      TEST     60,000  3
random_slow_1      SLOW     60,000  1, engine 0 at one eighth of ``clk``
random_wide_1      WIDE     50,000  1, sixteen engines
random_timer_1     TIMER    40,000  1, the period timer on from reset
random_minimal_1   MINIMAL  40,000  1, one engine
random_prod_1      PROD     60,000  1, the production row
random_prod_2      PROD     60,000  2, the production row
=================  =======  ======  =====================================

On the production row the power-on steps time out only after 716,800
cycles or more, and an engine that ignores a start while its ``done`` is
still low from its reset is taken as running until then. On a row whose
power-on watchdog exceeds 20,000 cycles, the random test therefore turns
the next program of an engine that is idle with ``done`` low into an
accepting run whenever that program would ignore the start with ``done``
held. Refusals with ``done`` high, low pulses, busy engines and every
other program kind are left as drawn, and the other rows' random tests
keep the ignored start with ``done`` low. The production row's SHIFT
resets to 10, so a step of its random tests times out only after a SCHED
write with a small SHIFT, and its HOLD_WAIT of 9,600 cycles makes each
missed window long.

Every engine has a queued program for each of its first 400 start rises.
About 84 % of the programs accept the run, with runs from 1 to 1,200
engine cycles, ``pass`` low in one run in five and ``pass`` resolving a
cycle late in one in seven. The others refuse with ``done`` held high or
with a low pulse, which is sometimes long enough to be taken as a run.
Engines also start runs of their own, and their reset alone is pulsed, after
which each starts a run of its own.

The actions are these:

* setting writes of random step entries (sometimes with no engine, bits at
  or above NE or a timeout below ACCEPT + G), SCHED (ranges, SHIFT up to 31,
  enables) and HOLD_WAIT (0 and small values among them), refused while
  BUSY, LOCKED or unreleased,
* keyed START, keyed commands with random bits, STOP often while the
  period timer runs and LOCK rarely, CTRL writes without the key, writes
  with partial strobes, to read-only registers and to unmapped addresses,
* ABORT and CLEAR at random edges, or at or next to the next request
  edge, grant, request rise, step start, step end or schedule end, found by
  running a copy of the model ahead,
* the period timer on and off at PERIOD 1 to 3,000, and a START or a
  setting write at the edge of a timer request,
* system responses with grant latencies from 0 to 40 cycles or none,
  releases from 0 to 60 cycles after the request falls, early drops, and an
  acknowledge held high,
* ``rst_n`` at random edges or next to an event, with the engines reset or
  left running, ``por_go`` high through the release or raised later, and an
  access at the first access edge r + 2,
* reads of every register of the map at random edges, and waits.

random_test_1, random_wide_1 and random_timer_1 start with ``por_go`` low
and write settings and a START before it rises, which must all be refused,
so the power-on schedule runs the row's values. A later reset leaves
``por_go`` low in three cases of ten. ``gen_case.py`` prints what a run reached: schedules by
kind and end, outcomes by code, ABORT edges by phase, resets by phase, and
the START and timer requests that met at one edge.

System test
===========

The system test ``stc.sys.por_field`` (``dv/stc/sys``, and
``stc.vsys.por_field`` under Verilator) runs the TEST row over three memory
BISTs, one with stuck-at cells, and the logic BIST at its MINIMAL row,
through their ``por_start``, ``done`` and ``pass`` pins. ``por_go`` is the
scan network's ``repair_done``. The power-on schedule and one field
schedule run, and the test checks each engine's run length against the
engine's own run formula, the step and schedule edges, the outcomes,
results and faults, and ``sys_release``. After a CLEAR, the field range
becomes step 15 alone, naming the good memory BIST with a timeout of half
its run: the step ends at s + T with TIMEOUT and sets HUNG; a schedule
started while that run goes on finds the engine HUNG at its start edge,
raises no start and takes no time; the run then ends with its own length
and ``pass``, its done rise clears HUNG, and with a longer timeout the
engine runs and passes again.

Cover points
============

The features that the tests must reach are cover properties, each labelled
``cov_<name>``, in the cover modules of ``dv/stc/cov``, bound to the engine
port, the sequencer and the access unit. They read the units' ports of the
interface specification only, and keep the history they need in flops of
their own. A label counts the hits of every instance, so a point of the
engine port is met when any port hits it. The reset labels are sampled at
the first edge with ``rst_n`` low, against the phase of the cycle before,
in flops that start at 0 and are not reset. ``make coverage-stc`` fails
while a label of the tables below is unhit.

In the per-test data of the last ``make coverage-stc`` run every label was
hit by at least one directed test. The random tests between them hit every label except
cov_stop_locked, because LOCK and STOP rarely meet in one of their runs.

Engine port
-----------

The cover module of ``ast_stc_engine`` sees a step start at an edge with
``go`` and ``sel`` high, and an outcome at the edge at which ``running``
falls or, for HUNG and BUSY, at the start edge itself. ``seen``, ``hung``
and ``done_seen`` in the cycle of an edge are SEEN, HUNG and D at that
edge. The module delays ``eng_pass`` by two flops to get P.

The following table gives each label, what hits it and top-level tests
that hit it in that run.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - What it hits
     - Tests
   * - cov_eng_pass, cov_eng_fail
     - ``running`` falls with outcome PASS, and with FAIL
     - outcome_fail
   * - cov_eng_busy
     - a step starts with ``seen`` high, ``done_seen`` low and ``hung`` low
     - outcome_busy, sr1_busy_own_run
   * - cov_eng_hung
     - a step starts with ``hung`` high
     - hung_later_step, hung_read
   * - cov_eng_accept_unseen
     - a step starts with ``seen``, ``done_seen`` and ``hung`` low (rule 3)
     - por_test, reset_engine_running
   * - cov_eng_refused_high
     - REFUSED with ``done_seen`` high through the accept window
     - outcome_refused_high
   * - cov_eng_refused_pulse
     - REFUSED after ``done_seen`` was low in the window
     - outcome_refused_pulse, wide_outcomes
   * - cov_eng_accept_last
     - accepted with ``done_seen`` low at s + ACCEPT and high at s + ACCEPT
       - 1
     - sr1_accept_window
   * - cov_eng_timeout_hung
     - TIMEOUT at ``expire`` with ``hung`` rising
     - outcome_timeout, timeout_edge
   * - cov_eng_timeout_done
     - TIMEOUT at ``expire`` with ``done_seen`` high, so ``hung`` stays low
     - timeout_edge
   * - cov_eng_timeout_rule5
     - TIMEOUT at an ``expire`` edge that follows a seen rise of D (rule 5
       at s + T)
     - timeout_edge
   * - cov_eng_hung_clear
     - ``hung`` falls
     - hung_later_step, sr1_stale_timeout
   * - cov_eng_pass_late
     - PASS with P low at the seen rise and high one edge later
     - outcome_pass_late

Sequencer
---------

The cover module of ``ast_stc_seq`` sees a schedule end at the edge z at
which STATUS.BUSY falls, and a refused request at an edge at which REFUSED
rises with BUSY low. It keeps the request edge a, the grant edge g, the last
step start s and the last step end f from ``hold_start``, ``count_run``,
``eng_go`` and ``eng_running``. The field range and step flags are the
settings inputs, which cannot change while BUSY is set.

The following table gives each label, what hits it and top-level tests
that hit it in that run.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - What it hits
     - Tests
   * - cov_end_por_pass, cov_end_por_fail, cov_end_por_abort
     - a power-on schedule ends with PASS, without PASS and not aborted,
       and aborted
     - por_test, por_sof_fail, abort_power_on
   * - cov_end_field_pass, cov_end_field_fail
     - a field schedule whose steps all ran ends with and without PASS
     - start_keyed, outcome_fail
   * - cov_end_sof
     - a schedule ends after a step ran, not aborted, with the last step of
       its range NOT_RUN
     - sof_stop, por_sof_fail
   * - cov_end_missed
     - a field schedule ends with NO_GRANT
     - hold_not_granted
   * - cov_end_abort_hold, cov_end_abort_gap, cov_end_abort_start,
       cov_end_abort_running, cov_end_abort_step_end
     - an ABORT ends a field schedule before its grant, between a step end
       f and the next start, at the edge at which a step would start, while
       ``eng_running`` is not 0, and at a step end edge f
     - abort_hold_wait, abort_between_steps, abort_start_edge,
       abort_running, abort_end_edge
   * - cov_crit_left_sof, cov_crit_left_abort
     - ``fault_crit`` rises at z of a stop-on-fail end, and of an aborted
       schedule, with a critical step NOT_RUN
     - sof_stop, abort_power_on, abort_hold_wait
   * - cov_req_start, cov_req_timer, cov_req_join
     - ``start_taken`` alone, ``timer_taken`` alone, and both at one edge
     - start_keyed, timer_period_large, start_meets_timer
   * - cov_start_busy, cov_start_unreleased
     - ``cmd_start`` not taken while BUSY, and before the release
     - start_while_busy, start_before_release
   * - cov_timer_busy, cov_timer_unreleased
     - ``timer_req`` not taken while BUSY, and before the release
     - timer_while_busy, timer_from_reset
   * - cov_start_abort_idle, cov_start_abort_busy
     - ``cmd_start`` and ``cmd_abort`` at one edge, taken, and while BUSY
     - abort_collide
   * - cov_stale_ack
     - a request taken with ``ack_seen`` high, and ``sys_hold_req`` rising
       later
     - hold_stale_ack, timer_period_one
   * - cov_grant_at_expire
     - ``count_run`` at the edge of ``hold_expire``
     - hold_not_granted
   * - cov_ack_drop
     - ACK_DROP rises
     - hold_ack_drop
   * - cov_clear_meets_set
     - ``cmd_clear`` at an edge at which a fault output or sticky flag of
       the sequencer rises
     - clear_meets_fault
   * - cov_refuse_range, cov_refuse_no_engine, cov_refuse_short,
       cov_refuse_no_wait
     - REFUSED rises with CAUSE 1, 2, 3 and 4
     - refusal_causes
   * - cov_refuse_several
     - a refused request that breaks a higher cause too
     - refusal_causes
   * - cov_irq_end, cov_irq_missed
     - ``irq`` rises from END and from MISSED
     - irq_enables, timer_while_busy
   * - cov_eng_reuse_g
     - an engine started again exactly G cycles after its start fell (SR5)
     - sr5_shared_engine, sr5_slow_engine
   * - cov_reset_hold, cov_reset_step, cov_reset_gap, cov_reset_released
     - ``rst_n`` low in the hold wait, in a step, between steps, and idle
       after the release
     - reset_phases

Access unit
-----------

The cover module of ``ast_stc_regs`` decodes the APB inputs in the access
cycle and keeps its own LOCKED flag from the LOCK commands it sees.

The following table gives each label, what hits it and top-level tests
that hit it in that run.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - What it hits
     - Tests
   * - cov_lock
     - a keyed LOCK
     - lock_writes
   * - cov_write_locked, cov_write_busy, cov_write_unreleased,
       cov_write_timer
     - a full-strobe setting write with ``pslverr`` while locked, while
       ``busy``, while ``released`` is low, and at an edge with
       ``timer_taken``
     - lock_writes, start_before_release, timer_meets_write
   * - cov_write_strobe, cov_write_read_only, cov_write_unmapped
     - a write with ``pstrb`` other than 4'b1111, a write to a read-only
       register, an access outside the map
     - access_map
   * - cov_key_error
     - ``key_error``
     - start_keyed
   * - cov_command_empty, cov_abort_idle
     - a keyed CTRL write with no command bit, and a keyed ABORT while
       ``busy`` is low
     - abort_collide
   * - cov_periodic_set, cov_periodic_clear
     - ``periodic_set``, and a SCHED write that clears PERIODIC from 1
     - timer_period_large
   * - cov_stop, cov_stop_busy
     - a keyed STOP with PERIODIC set, not locked, and the same while
       ``busy``
     - stop_period_one, stop_with_start
   * - cov_stop_locked
     - a keyed STOP with ``pslverr`` while locked
     - stop_locked
   * - cov_stop_timer
     - a keyed STOP at an edge with ``timer_taken``
     - stop_with_start

Checkers and proofs
===================

The bound checkers of ``dv/stc/sva`` read the ports of the interface
specification only. ``ast_stc_pins_chk`` is bound to ``ast_stc``,
``ast_stc_seq_chk`` to the sequencer, ``ast_stc_engine_chk`` to every engine
port and ``ast_stc_timer_chk`` to the timers. They run in every top-level
test and in the system test, and the simulator fails a test on any failed
assertion.

The following table gives the rules that the checkers assert.

=============================  ================================================
Checker                        Rules
=============================  ================================================
``ast_stc_pins_chk``           every start low for at least G cycles between
                               runs (``a_start_low_g``), the starts of a step
                               rise together, ``sys_hold_req`` rises only with
                               the acknowledge seen low, a field start only
                               after a fresh grant, ``sys_release`` never falls
                               and only after a power-on request, each
                               schedule within the sum of its timeouts and
                               overheads
``ast_stc_seq_chk``            ``eng_go`` with ``wd_start``, only while BUSY,
                               between steps and never at an ABORT edge, the
                               step's entry held while it runs, the next start
                               exactly G after the step's last outcome
                               (``a_overhead_exact``), the grant as the first
                               acknowledge rise after the request
``ast_stc_engine_chk``         the port against a reference port of the six
                               outcome rules, one outcome per started run
                               decided at the edge at which ``running``
                               falls, no outcome from a ``done`` level that
                               was high at the start edge or in the accept
                               window, SEEN and HUNG
``ast_stc_timer_chk``          ``wd_expire`` exactly TIMEOUT x 2^SHIFT after
                               ``wd_start``, ``timer_req`` exactly PERIOD
                               apart, ``hold_expire`` exactly HOLD_WAIT after
                               ``hold_start``
=============================  ================================================

The proofs of ``dv/formal/stc_*`` take the whole block at a small row, with
the engines' ``done`` and ``pass``, ``sys_hold_ack``, ``por_go`` and later
resets free and the APB master held to legal transfers. Every proof is
bounded, and each property is also asserted by the bound checkers. The
following table gives each job, its row, its properties and its depth.

.. list-table::
   :header-rows: 1
   :widths: 14 12 52 22

   * - Job
     - Row
     - Properties
     - Depth
   * - stc_outcome
     - MINIMAL
     - Each engine port matches a reference port of the outcome rules at
       every edge: ``running`` and the start rise only at a step start
       edge and fall once at o, the outcome is written at o and only there,
       and a PASS or FAIL needs a ``done`` seen high after acceptance.
     - 60 steps, and a cover of every outcome within 40
   * - stc_start
     - TIMER
     - Every start is low at least G cycles before it rises, rises only at
       a step start edge and only when every start is low, and after the
       release only with the request high and an acknowledge rise seen
       after the request rose. The request rises only with the acknowledge
       seen low.
     - 56 steps
   * - stc_length
     - MINIMAL
     - A schedule ends no later than its go edge plus the sum over its
       steps of G + TIMEOUT x 2^SHIFT, plus 1. ``sys_release`` never falls
       while ``rst_n`` is high.
     - 80 steps for the power-on schedule without APB transfers, 56 with a
       free APB master

The three jobs passed when run alone by the formal rule that ``make
formal`` uses, in 5 minutes 35 seconds of wall time with two jobs at once.

Mutants
=======

The mutant table ``dv/stc/mutants/table.rst`` holds 30 deliberate one-line
faults drawn by ``scripts/mutants.py --block stc draw`` from the five units
of the block, half in control logic and half in datapath lines, at least one
row of each class from every unit that has such lines. ``make mutants-stc``
applies each to a copy of the RTL and runs its test, and ``make
mutants-stc-ci`` fails on a survivor among the units listed in
``dv/stc/mutants/mutants.mk``. The results are written to
``dv/stc/mutants/results.rst``.
