.. ===========================================================================
.. design_review.rst : review findings against the plan and their tests
.. ===========================================================================

#############
Design review
#############

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults they could
show. A second review of the plan added cases R1 to R6. Every finding was
fixed in the plan and the specification, and each row names the tests or runs
that would fail if the fault came back. Test names are those printed by
``make test`` (unit, top and case tests) or the make target named.

Findings
========

The findings of the first review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR1
     - Rerun-and-skip skipped by a count of fails. A rerun starts from other memory content, so a transition fault can add a record before the resume point, and a record is stored twice or lost.
     - high
     - SKIP and RESUME are positions (op number, port) carried in the op tag. The assumption that faults' state is rewritten before the resume point is stated in the specification.
     - case.a6_rerun_tf_differs, case.a4_stuckcol_rerun, case.g2_stuckcol_rerun
   * - DR2
     - The look-ahead moved loop 1's variable while the last element of the body still ran, so a 2^1 element went on in 2^2 order and records carried the next iteration's counters.
     - high
     - Each resolved segment carries its entry, i, background and loop values. The generators and the op tag read only the running segment.
     - case.a4_order_pow2_loop, case.mix8_dof_normal, formal seq_issue
   * - DR3
     - One loop-1 count for the whole run left address bits of a larger group untested by the decoder-open program.
     - high
     - LOOP1 COUNT 0 means every address bit of the group, resolved per group; 2^i is defined for any N.
     - make fault-stats (each group of cluster 4), case.mix8_dof_rerun
   * - DR4
     - Stop-on-fail with eight failing ports and Lg = 3 overflows the FIFO with in-flight records, which were then lost.
     - medium
     - RESUME is latched at the first unstored record or after the last issued op; CONTINUE reruns by position.
     - case.mix8_allports_stop, case.a4_stuckcol_stop
   * - DR5
     - After a write with the MASK class the expected value only knew even and odd bits, so MASK = 0x00FF failed every address of a good memory.
     - medium
     - Reads carry a class selector with one polarity per class; checkerboard uses the physical column parity.
     - case.a6_masktest_good, case.a6_masktest_wm0, case.a6_masktest_wm1
   * - DR6
     - ABORT in the middle of a transparent march handed back a slice with inverted words and nothing reported it.
     - high
     - After the grant, ABORT in transparent mode waits for the bounded run to end. rst_n during the hold leaves the slice undefined, as specified.
     - top.tr_abort
   * - DR7
     - At power-on the masters are in reset with hold_ack low, so a zero grant timeout hangs boot and a non-zero one fails every boot.
     - high
     - Integration rule: hold_ack is high while the master is in reset. The timeout resets non-zero, marks the group untested and the run goes on.
     - top.pass_timeout, top.dr7, case.st4_timeout
   * - DR8
     - rst_n alone reset the clk half of the serial register's toggle handshake, so the last START or FAIL_POP was replayed after reset.
     - high
     - rst_n restarts both halves of the serial register's handshake from 0, so no command is replayed or created, and CORE_RESET is set. trst_n leaves the handshake alone, so an issued command is performed exactly once.
     - top.dr8, top.tdr_resets, unit.tdr
   * - DR9
     - A registered program check lagged one cycle, so a write of PAUSE0 = 0 followed at once by a start ran a 2^32-cycle pause.
     - medium
     - The check is computed from the next state of the configuration and its reset value is the power-on program's result.
     - top.refusals, top.dr9
   * - DR10
     - A transparent element in an order other than the prediction pass's gave a different signature on a good memory.
     - high
     - A transparent program uses one order, up or down; the prediction runs it up; the start check enforces it.
     - top.tr_keep_* (orders 0, 2, 4, 5), case.a6_tr_refuse_mixed_orders
   * - DR11
     - Counting from start, the first op reached stage I two or three edges late, so the fill exceeded Lg + 4.
     - medium
     - Entry 0's segment is ready at the grant; the count starts at the grant edge.
     - top.cycles_* (grants high and late)

The cases of the second review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - The transparent start check only asked that each address's last write had polarity 0, so up (r1, w0) or a masked write was accepted and left the slice inverted.
     - high
     - The check tracks content polarity from 0 through the program, refuses a read whose polarity differs from it, any class other than ALL, and a final polarity other than 0.
     - case.a6_tr_refuse_r1w0_first, case.a6_tr_refuse_masked_write, case.a6_tr_refuse_inverted_end
   * - R2
     - With grants already high, an acknowledge left over from the last run was taken as the grant of a new start, while the master had already begun a functional write.
     - high
     - A grant needs hold_ack high at an edge where hold_req was already high. The master drops hold_ack at the first edge that samples hold_req low.
     - top.stale_ack
   * - R3
     - A PAUSE in a transparent program held the port for up to 2^32 cycles, and ABORT waits for the run to end.
     - high
     - A transparent program holding a PAUSE (or a LOOP) is refused at start.
     - case.a6_tr_refuse_pause, case.a6_tr_refuse_loop
   * - R4
     - The pass pin was undefined when a grant timeout left ports untested, so a chip could boot on an untested SRAM.
     - high
     - PASS is 1 only when the run completed, every enabled port was tested and no read failed.
     - top.pass_timeout, case.st4_timeout
   * - R5
     - Fail counters counted the same fails again on every rerun.
     - medium
     - In stop-on-fail and rerun-and-skip modes only stored records are counted; in normal mode every failing read is counted.
     - case.a6_counters_r5_rerun, unit.fail_count
   * - R6
     - If CONTINUE found the FIFO full, the first record at SKIP was dropped, issue never stopped again and the rest of the group's fails were lost.
     - high
     - Stop-on-fail stops at the first failing record at or after SKIP, stored or not.
     - top.continue_full, case.l3_final_read_stop, case.g2_stuckcol_rerun

The program check was later moved off the write cycle, with a pending start.
R7 and R8 are the hazards that change was designed around. R9 to R14 are the
cases of its review, which was given only the requirements and the
specification. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R7
     - The program check ran on the next-state configuration in the cycle of the write and missed the 96 MHz clock. A check moved to the registered values would let a START right after a configuration write act on the old result.
     - high
     - The check is a two-stage pipeline on the registered configuration. Every accepted configuration write restarts it, and a start waits as a pending start until ``w + 3``.
     - top.startcheck_flips, top.startcheck_flips_tdr, unit.prog_check, unit.regs
   * - R8
     - A START over the serial register left pending while an APB write changed the configuration would be checked against one program and run another.
     - high
     - Configuration writes are refused with ``pslverr`` while a start is pending, up to and including the start edge.
     - top.startcheck_mixed, top.startcheck_pending
   * - R9
     - A START joining a pending start had its MODE and TRANSPARENT ignored, so a transparent test could run as a destructive march.
     - medium
     - A CTRL write while a start is pending sets MODE and TRANSPARENT as when idle, and the start is checked with the values in force at ``s``.
     - top.startcheck_pending
   * - R10
     - An ABORT written after a START but before the start edge was lost, and a master that never granted held the block busy.
     - medium
     - An ABORT written while a start is pending is held and acts at ``s + 1`` if the start is accepted.
     - top.startcheck_pending, top.startcheck_tr_base
   * - R11
     - A ``por_start`` rise at the edge of a configuration write, also at the first edge out of reset, had two readings of its start edge.
     - medium
     - The write takes effect and the start acts at ``w + 3`` when no start was pending.
     - top.startcheck_pending, top.startcheck_por_write, top.startcheck_por
   * - R12
     - A loop variable of BG 7 or ORDER 7 could take a value with no defined code and still be accepted by the text of the LOOP rule.
     - medium
     - Any value outside BG 0 to 4 or ORDER 0 to 5 is refused with code 4.
     - top.startcheck_flips, model tests
   * - R13
     - The PORTS and ORDER rules refused transparent starts that PORT_EN and the group geometry do not affect.
     - medium
     - A transparent start skips codes 2 and 6.
     - case.tr_a6_port_en_zero, case.tr_mix8_port_en_zero, case.tr_l3_gray_rows24, case.tr_st4_gray_port2
   * - R14
     - A TR_BASE written past the last whole slice made the transparent engine address words beyond the memory, and the advance after a run was not specified for aborts and timeouts.
     - high
     - A slice that ends above WORDS is refused with code 8. TR_BASE advances at ``r`` of a completed run only, and wraps to 0 when the next slice would not fit.
     - top.startcheck_tr_base, case.tr_l3_refuse_slice_end, case.tr_st4_refuse_slice_end
