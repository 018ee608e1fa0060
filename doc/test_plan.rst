.. ===========================================================================
.. test_plan.rst : features, cover points and the tests that hit them
.. ===========================================================================

##########################
Astoria-MBIST test plan
##########################

.. sectnum::

.. contents::
   :local:
   :depth: 1

Verification
============

The block is verified by self-checking top-level tests, by case tests whose
expected logs come from the reference model, and by unit testbenches of the
hardest units. The features of the specification that a test must reach are
written as cover properties. Each is labelled ``cov_<name>`` and sits in a
checker module bound to the RTL module that holds its signals
(``ast_sequencer``, ``ast_fail_fifo`` and ``ast_mbist``). The tck/clk ratio
is a testbench setting, so its cover property is placed in the top-level
testbench. Each checker also counts the hits of its points and prints one
``cover`` line a point at the end of a simulation, because the simulator keeps
no coverage data of its own.

A cross is a generate loop of cover properties over the values that the
design can reach, one property per value. A label is met when at least one
coverage point carries it and every point that carries it, in every generate
and bound instance, was hit at least once over the whole test run. Test names
are those printed by ``make test``. ``make coverage`` checks every label of
the cover-point column below against the merged coverage data of all tests.

Cover points
============

The following table lists each feature, its cover points and the tests that
between them hit every point of the row's labels. The counts were taken from
simulator runs of the whole test suite with the checkers bound.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature
     - Cover point
     - Test
   * - Address orders 0 to 5, up and down, at group latencies 1 to 3 (order
       taken at the element load)
     - cov_order_dir_lat
     - top.cycles_1_1, top.cycles_1_2, top.cycles_2_1, top.cycles_2_2,
       case.l3_order_rowfast, case.l3_order_complement, case.st4_dof_rerun,
       case.a4_npsf_inv, case.mix8_npsf_inv, case.a6_order_gray,
       case.l2_order_gray, case.g2_order_gray, case.st4_late_grant
   * - Backgrounds 0 to 4, each with random inversion off and on
     - cov_bg_inv
     - case.a6_bg_loop, case.a6_bg_loop_inv, case.a6_bg_random
   * - Read classes ALL, EVEN and MASK, write classes ALL, EVEN, ODD and MASK
     - cov_read_class, cov_write_class
     - case.a6_mask_good, case.a6_masktest_good
   * - Start refused with each code from 1 (BUSY) to 8 (TRANSPARENT)
     - cov_refusal
     - top.refusals, case.a6_tr_refuse_pause
   * - One to eight records pushed into the fail FIFO at one edge
     - cov_push
     - case.w8_together_stop
   * - Fail FIFO full
     - cov_fifo_full
     - case.a4_stuckcol_normal, top.continue_full
   * - OVERFLOW in normal mode
     - cov_overflow_normal
     - case.a4_stuckcol_normal, case.a6_counters_normal
   * - FAIL_POP at the edge of a push, and at a full edge where the pop
       frees no slot
     - cov_pop_push, cov_full_pop_push
     - top.pop_meet
   * - SKIP and RESUME at a record that shares its op number with a record of
       another port
     - cov_skip_shared, cov_resume_shared
     - case.g2_rerun_split, case.mix8_allports_stop, top.continue_full_mix8
   * - Stop-on-fail stop and CONTINUE
     - cov_stop_on_fail, cov_continue
     - case.a4_marchc_stop, case.w8_together_stop
   * - CONTINUE written while the fail FIFO is full
     - cov_continue_full
     - top.continue_full, top.continue_full_mix8
   * - Rerun-and-skip rerun, and a rerun that fills the FIFO and stops again
     - cov_rerun_start, cov_rerun_refill
     - case.a4_stuckcol_rerun, case.g2_rerun_pair_full
   * - PAUSE0 or PAUSE1 of 1, 2 and 2^32-1 cycles loaded by a PAUSE entry
     - cov_pause_load
     - case.a4_pause_1, case.a4_pause_2, top.abort_states
   * - Grant timeout
     - cov_grant_timeout
     - case.st4_timeout, top.pass_timeout
   * - ABORT while waiting for a grant
     - cov_abort_wait
     - top.abort_states, top.tdr_meet
   * - ABORT while running and inside a pause
     - cov_abort_run, cov_abort_pause
     - top.abort_mid, top.abort_states, top.abort_pause_edges
   * - ABORT while STOPPED and in WAIT_DRAIN
     - cov_abort_stopped, cov_abort_drain
     - top.abort_states
   * - ABORT in a transparent run, before the grant and held after it
     - cov_abort_tr_wait, cov_abort_tr_held
     - top.tr_abort
   * - ``rst_n`` alone during a run
     - cov_rst_mid_run
     - top.reset_mid, top.tr_reset, top.dr8
   * - ``trst_n`` alone during a run
     - cov_trst_mid_run
     - top.tdr_resets, top.dr8
   * - Serial register commands at tck periods of 6, 14, 46 and 122 against a
       clk period of 10
     - cov_tdr_ratio
     - top.tdr_flow_3, top.tdr_flow_7, top.tdr_flow_23, top.tdr_flow_61
   * - A fail on the final read of a pass, at group latencies 1 to 3
     - cov_final_read_fail
     - case.a4_stuckcol_normal, case.l2_boundary_wr, case.l3_final_read,
       case.g2_final_read_lat3
   * - A write and a read of one address across an element boundary
     - cov_boundary_write_read
     - case.l2_boundary_wr, case.a6_automaton_boundary, case.a4_por_good
   * - A one-cycle pause
     - cov_pause_one_cycle
     - top.pause_1, case.a4_pause_1, case.a4_pow2_pause1
   * - The FIFO filling on the cycle a rerun starts
     - cov_continue_full, cov_rerun_refill
     - top.continue_full, case.g2_rerun_pair_full
   * - A functional request in the middle of an element, in a march run and
       in a transparent run
     - cov_func_mid_element, cov_func_mid_transparent
     - top.func_mid, top.tr_func

Notes on the cover points
=========================

No element of the ROM reads with class ODD, so the read-class cross has no
ODD point. The ODD class is covered by the writes of elements 16 and 18.

The final-read point is sampled in the cycle before the release edge, when
stage K holds the last op of the pass. A transparent run is excluded, because
its records are signature records.

A rerun-and-skip rerun starts only when the FIFO is empty, so it cannot start
with the FIFO full. The corner case of a FIFO that fills as a rerun starts is
therefore covered in two parts. In stop-on-fail mode CONTINUE is written with
the FIFO full, so the rerun meets a full FIFO at its first record. In
rerun-and-skip mode a rerun fills the FIFO again and stops.

The ``rst_n`` point records whether a run was in progress at the last clock
edge before ``rst_n`` fell, with ``trst_n`` high throughout, and is hit when
the clk domain leaves reset. The ``trst_n`` point is hit at a clock edge
with ``trst_n`` low, ``rst_n`` high and a run in progress.

Test cluster 9 of the testbench has eight ports in one group (32 words,
column mux 4, latencies 1 to 3), so that eight ports can fail on one op.

Proofs and their assertions in simulation
=========================================

Five proof jobs in ``dv/formal`` are run by ``make formal``. The proof tool
takes immediate assertions and one-expression clocked assertions only, so a
multi-cycle property is written there with helper state in the harness. Every
property that a job proves is also stated as a concurrent assertion in a bound
checker of ``dv/sva``, where it runs in every test that instantiates the
checked module. The simulator runs the checkers with assertions enabled and
fails a test on any failed assertion. None of these assertions uses the
sequence operators ``or``, ``within`` or ``[->N]``, which Verilator does not
check. Checker state is kept to flags, counters and arrays indexed by
address.

The bound checkers are these. ``ast_addr_gen_chk``, ``ast_collar_chk`` and
``ast_sequencer_chk`` are bound in every top-level test and case.
``ast_transparent_chk`` is bound in ``unit.transparent`` and in every
top-level test and case, but it only acts during a transparent run.
``ast_addr_gen_chk`` also runs in ``unit.addr_gen``, and ``ast_collar_chk``
in ``unit.collar``.

The following table maps each proved assertion to its concurrent form. A row
names the proof's assertion by what it states.

.. list-table::
   :header-rows: 1
   :widths: 13 27 22 20 18

   * - Job
     - Property
     - Assertion in the checkers
     - Runs in
     - Notes
   * - addr_visit
     - The address stays below the group's words while an element runs.
     - ``ast_addr_gen_chk.a_in_range``
     - unit.addr_gen, every top-level test and case
     - The proof covers orders 0 to 5 at 16, 64 and 48 words. Simulation
       covers the orders and geometries that the tests run.
   * - addr_visit
     - LAST is high exactly at the last address of an element.
     - ``a_last_after_n``
     - as above
     -
   * - addr_visit
     - Each address is visited at most once in an up element and in a down
       element.
     - ``a_visit_once``
     - as above
     - The checker keeps the visited addresses of the running element in an
       associative array, so it has no size limit.
   * - addr_visit
     - By the last address every address was visited, so each is visited
       exactly once.
     - ``a_visit_all`` with ``a_visit_once``
     - as above
     -
   * - addr_visit
     - The down element visits the up element's addresses in reverse.
     - ``a_down_reverses_up``
     - as above
     - Compared only once both directions of the same order, i and geometry
       have completed. The checker prints the number of pairs compared, for
       example 9 in each top.cycles test and 3 in case.a4_por_good. It is 0
       in the pause and transparent tests, whose programs have no such
       pair.
   * - collar_bypass
     - Outside test mode, as registered at the collar, the SRAM pins equal
       the functional pins.
     - ``ast_collar_chk.a_bypass_after_release``, and ``a_bypass_pins`` with
       ``a_select_follows`` and ``a_reset_is_bypass``
     - unit.collar, every top-level test and case (top.bypass and
       top.func_mid drive functional traffic)
     - ``a_bypass_after_release`` registers test mode in the checker, apart
       from the design, as the proof's harness does. It is disabled in reset,
       where ``a_reset_is_bypass`` and ``a_bypass_pins`` hold.
   * - collar_bypass
     - Functional read data equals SRAM read data.
     - ``a_read_data_passes``
     - as above
     -
   * - seq_issue
     - From the first to the last op of a pass an op issues every cycle,
       except for the pause.
     - ``ast_sequencer_chk.a_gap_is_pause`` with ``a_pause_exact``
     - every top-level test and case
     - Every gap between two ops of one pass must be a pause whose length
       equals its register. A stop, resume or group change starts a new
       pass. ``a_one_op_per_cycle`` states the same on the sequencer's
       internal issue conditions. The checker prints the number of gaps
       checked. Gaps occur in top.pause_1, top.pause_2, top.pause_big,
       top.abort_pause_edges, top.tdr_flow_*, top.startcheck_flips,
       top.startcheck_mixed, case.a4_pause_*, case.a4_ret_*,
       case.a4_pow2_pause1 and case.mix8_ret.
   * - seq_issue
     - Op 0 issues in the cycle after the grant edge.
     - ``a_op_after_grant``
     - every top-level test and case
     - Not applied to a transparent run or a program that starts with a
       PAUSE.
   * - seq_issue
     - The look-ahead has the next segment whenever issue asks for it.
     - ``a_lookahead_ready``
     - every top-level test and case
     -
   * - seq_pause
     - A pause never outlasts its register value.
     - ``a_pause_not_long``
     - every top-level test and case
     - A pause cut by ABORT, a stop or a pass start is no longer followed.
       A pause taken at the edge where an ABORT acts is not followed at all.
       An op can still load stage I at that edge and is seen one edge later,
       so the checker ends an open pause one edge after the ABORT and the op
       ends it as usual. top.abort_pause_edges writes ABORT at each edge of
       a pause.
   * - seq_pause
     - The op that ends a pause issues exactly after it.
     - ``a_pause_exact``
     - as above
     -
   * - seq_pause
     - While pausing, the pause is open and no op issues.
     - ``a_pausing_gap``
     - as above
     - This and the three rows below are the proof's strengthening
       invariants. They are checked in normal mode without an ABORT, the
       proof's environment, because a stop or an ABORT ends a pause early.
   * - seq_pause
     - While pausing, the sequencer runs, is not stopping or done, holds no
       element and has a valid next element.
     - ``a_pausing_state``
     - as above
     -
   * - seq_pause
     - While pausing, cycles run plus the count left equal the pause length,
       and the count is between 1 and the length.
     - ``a_pausing_count``
     - as above
     -
   * - seq_pause
     - An open pause is either still pausing or ends with an op.
     - ``a_pause_open_pausing``
     - as above
     -
   * - seq_pause
     - The pause counter's end flag matches its count.
     - ``ast_down_count_chk.a_at_one`` and ``a_count``
     - every top-level test and case
     - The proof also states the counter's internal LOW_ZERO and AT_ZERO
       flags. Simulation checks the count and AT_ONE against a plain count
       instead.
   * - transparent_restore
     - A run over a fault-free memory restores the slice content.
     - ``ast_transparent_chk.a_restore`` with ``a_clean_run_passes``
     - unit.transparent, top.tr_keep_*, top.tr_func, top.tr_abort,
       top.startcheck_tr_base, case.a6_tr_linear_good,
       case.a6_tr_saf_outside, case.g2_tr_automaton_port1,
       case.l2_tr_gray_good, case.l3_tr_complement_good, case.tr_*
     - ``a_restore`` requires that the last value written to each address of
       the slice equals the content read by the prediction pass. The
       top-level tr_keep tests also compare the memory before and after.
   * - transparent_restore
     - A run over a fault-free memory ends without a signature mismatch.
     - ``a_clean_run_passes`` and ``a_mismatch_status``
     - as above
     - The checker models the slice from the prediction reads and the
       engine's writes. When every read returned the modelled value, no
       element may fail.
   * - transparent_restore
     - The run stays within its window and has ended by then.
     - ``a_run_bounded`` and ``a_release_edge``
     - as above
     - Stronger than the proof's bound, because the release edge must be
       exactly ``g + (k+1)*S + Lg + 4``, with k counted from the program by
       the element table of the specification. Also checked on the faulty
       runs of top.tr_saf, case.a6_tr_saf0 and case.a6_tr_saf1_down. The
       checker prints its count of timed runs and of runs with fault-free
       reads (85 and 80 per bench in unit.transparent).

The seq_issue job has two cover tasks. The first reaches the first element
turnaround at step 21 with all inputs free. The second reaches the release
after the last op of the whole pass (160 ops, eight turnarounds, both loops
and the pause) at step 171. It holds the start, grant and fail inputs to one
start, an immediate grant and no fails. These inputs only narrow the proofs'
environment, so the end of the pass is reachable there too. No cover reaches
the end of a pass at the 6-bit geometry.

Directed checks without a cover point
=====================================

The following table lists checks that are made by directed tests and by the
testbench's monitors rather than by cover points.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Check
     - Test
   * - Fail event pins against the model's list of every failing read, entry
       for entry (port, address, bits), in normal mode with overflow, in
       stop-on-fail and rerun-and-skip with their reruns, with eight ports
       failing together, on a mixed-latency group, on the final read, and
       with no event in a transparent run
     - top.events_stuckcol_normal, top.events_stuckcol_stop,
       top.events_stuckcol_rerun, top.events_allports_stop,
       top.events_mixed_rerun, top.events_final_read_stop,
       top.events_transparent
   * - Every event at its stage F edge (the SRAM sampled a read of the same
       address Lg + 2 edges before), failing bits non-zero and 0 at and
       above WIDTH, bits 0 without valid, pins of unused ports low
     - every top-level and case test
   * - Transparent runs in automaton order on random content with the
       signature records and MISR of the model, S 16 and 256, a good slice
       and a stuck cell that fails an up and a down element, with the content
       of every port unchanged afterwards
     - case.a6_tr_automaton_good, case.a6_tr_automaton_saf,
       case.tr256_tr_automaton_good, case.tr256_tr_automaton_saf
   * - ABORT held by a pending transparent start, with ``hold_ack`` already
       high (ABORT at the grant edge) and with a late grant
     - top.startcheck_tr_base
   * - ABORT at each edge of a pause of 1 to 3 cycles, from the edge that
       takes the pause to the edge where the next op loads stage I, for a
       pause after an element and at the start of a program. Each ABORT is
       checked for its ops, the release and DONE at ``x + Lg + 4``, ABORTED,
       UNTESTED and PASS low, and is followed without reset by a run of the
       same program with a pause of 1 to 300 cycles, every op at its edge
       and the release at ``g + K + P + Lg + 4``
     - top.abort_pause_edges
   * - LOOP refused by the body rule alone: the body of the LOOP at entry 2
       is the LOOP at entry 1, which no other rule of the design refuses
     - unit.prog_check, case.a4_refuse_loop_body

Simulator differences
=====================

Line, branch and cover-point coverage is measured with Verilator, because the
simulator counts none. ``make coverage`` runs every unit testbench and every
top-level and case test under Verilator with the plusargs and seed of the
simulator run, one build for each testbench and cluster. A run passes on exit
code 0, a ``TEST PASSED`` line and no error or assertion failure in its log.

The random-start tests (``*_rstart_*``) start from Verilator's own random
state (``+verilator+rand+reset+2`` with the test's seed). Verilator draws a
value for every variable without an initializer, including those of the
testbench, where the simulator randomizes the design's registers only.
Verilator is a two-state simulator, so the checks for unknown values never
fail under it, and ``$urandom`` gives other numbers than in the simulator for
the same seed.

The testbench was changed in the following places so that both simulators run
it. Each change keeps the behaviour seen by the design, and the simulator's
test run passes after them.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Change
     - Reason
   * - ``holds[$-count_groups()+1]`` is written as
       ``holds[holds.size()-count_groups()]``
     - Verilator 5.052 refuses ``$`` in an index expression that is more than
       a plain queue bound.
   * - One process (``bus_server``) makes every register access, and
       ``apb_access`` hands it the request
     - Verilator copies a task into each of its callers. With the serial and
       APB paths copied into every register access, the testbench became one
       C++ file of 166 MB.
   * - The APB pins are set with blocking assignments one time unit after the
       clock edge, and dropped after an access unless the next access starts
       at the same edge
     - Verilator 5.052 keeps the first of two nonblocking assignments to one
       variable in one time step of a suspended process (an open Verilator
       issue, "the second non-blocking assignment to the same variable in one
       time step is lost in a suspendable process"). The drop of ``psel`` at
       the end of an access then won over the next access, and the design saw
       ``penable`` without ``psel``.

The top-level build also differs in two options. Loops are not unrolled
(``--unroll-count 1``), because the testbench's model loops unrolled into
every caller, and the C++ is compiled at ``-O0``. The include folder of the
top-level testbench (``dv/tb``) is given on the command line, because
Verilator does not search the folder of the including file.

Two runs once failed under Verilator only. Their causes are given below.
Both were fixed without weakening a check, and both runs now pass in both
simulators and count in the coverage figures.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Cause and fix
   * - ``unit.tdr``
     - A testbench race. The ``trst_n`` task drives ``trst_n`` low in a
       forked branch and checks the access count after the join. The join
       can resume the task in the time step of the fall, and the
       ``negedge trst_n`` monitor that takes the count wakes on the same
       assignment. Either order is legal, and Verilator ran the task first,
       so it read the count of the previous pulse, five accesses earlier. The
       task now waits until the monitor has counted the fall.
   * - ``unit.fail_count``
     - A Verilator 5.052 defect. The ``$past`` of a net declared inside a
       generate block of the checker is never sampled and keeps its initial
       0, so ``a_total_step`` and ``a_rows_step`` fired on every cycle after
       the first count, and the two per-bit assertions were silently weaker.
       The four assertions now take ``$past`` of slices of the checker's
       input ports. Counter faults planted in a copy of the RTL (a step of
       two in FAIL_TOTAL, a row counted without a new row, a step of two in
       IO_COUNT) each fire the rewritten assertion in both simulators.
