.. ===========================================================================
.. design_review.rst : review findings against the plan and their tests
.. ===========================================================================

#############
Design review
#############

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults they could
show. A second review of the plan added cases R1 to R6. Every finding was
fixed in the plan and the specification, and each row names the test or run
that would fail if the fault came back. A row whose test comes with a unit
that is not built yet says so.

Findings
========

The findings of the first review are listed below.

====  ==========================================================  ========  ====================================================  =====================================
Row   Failing case                                                Severity  Fix                                                   Test or run
====  ==========================================================  ========  ====================================================  =====================================
DR1   Rerun-and-skip skipped by a count of fails. A rerun starts  high      SKIP and RESUME are positions (op number, port)       pending: see Test status
      from other memory content, so a transition fault can add              carried in the op tag. The assumption that faults'
      a record before the resume point, and a record is stored              state is rewritten before the resume point is
      twice or lost.                                                        stated in the specification.
DR2   The look-ahead moved loop 1's variable while the last       high      Each resolved segment carries its entry, i,           pending: see Test status
      element of the body still ran, so a 2^1 element went on in            background and loop values. The generators and
      2^2 order and records carried the next iteration's                    the op tag read only the running segment.
      counters.
DR3   One loop-1 count for the whole run left address bits of a   high      LOOP1 COUNT 0 means every address bit of the group,   pending: see Test status
      larger group untested by the decoder-open program.                    resolved per group; 2^i is defined for any N.
DR4   Stop-on-fail with eight failing ports and Lg = 3 overflows  medium    RESUME is latched at the first unstored record or     pending: see Test status
      the FIFO with in-flight records, which were then lost.                after the last issued op; CONTINUE reruns by
                                                                            position.
DR5   After a write with the MASK class the expected value only   medium    Reads carry a class selector with one polarity per    pending: see Test status
      knew even and odd bits, so MASK = 0x00FF failed every                 class; checkerboard uses the physical column parity.
      address of a good memory.
DR6   ABORT in the middle of a transparent march handed back a    high      After the grant, ABORT in transparent mode waits for  not built yet (transparent engine)
      slice with inverted words and nothing reported it.                    the bounded run to end. rst_n during the hold leaves
                                                                            the slice undefined, as specified.
DR7   At power-on the masters are in reset with hold_ack low, so  high      Integration rule: hold_ack is high while the master   pending: see Test status
      a zero grant timeout hangs boot and a non-zero one fails              is in reset. The timeout resets non-zero, marks the
      every boot.                                                           group untested and the run goes on.
DR8   rst_n alone reset the clk half of the serial register's     high      After rst_n the clk side takes the synchronized       not built yet (serial register)
      toggle handshake, so the last START or FAIL_POP was                   request as seen, drops a pending command and sets
      replayed after reset.                                                 CORE_RESET; trst_n is mirrored.
DR9   A registered program check lagged one cycle, so a write of  medium    The check is computed from the next state of the      pending: see Test status
      PAUSE0 = 0 followed at once by a start ran a 2^32-cycle               configuration and its reset value is the power-on
      pause.                                                                program's result.
DR10  A transparent element in an order other than the            high      A transparent program uses one order, up or down;     not built yet (transparent engine)
      prediction pass's gave a different signature on a good                the prediction runs it up; the start check enforces
      memory.                                                               it.
DR11  Counting from start, the first op reached stage I two or    medium    Entry 0's segment is ready at the grant; the count    pending: see Test status
      three edges late, so the fill exceeded Lg + 4.                        starts at the grant edge.
====  ==========================================================  ========  ====================================================  =====================================

The cases of the second review are listed below.

====  ==========================================================  ========  ====================================================  =====================================
Row   Failing case                                                Severity  Fix                                                   Test or run
====  ==========================================================  ========  ====================================================  =====================================
R1    The transparent start check only asked that each address's  high      The check tracks content polarity from 0 through the  not built yet (transparent engine);
      last write had polarity 0, so up (r1, w0) or a masked write           program, refuses a read whose polarity differs from   the check is in the program check
      was accepted and left the slice inverted.                             it, any class other than ALL, and a final polarity
                                                                            other than 0.
R2    With grants already high, an acknowledge left over from the high      A grant needs hold_ack high at an edge where          pending: see Test status
      last run was taken as the grant of a new start, while the             hold_req was already high. The master drops
      master had already begun a functional write.                          hold_ack at the first edge that samples hold_req low.
R3    A PAUSE in a transparent program held the port for up to    high      A transparent program holding a PAUSE (or a LOOP) is  not built yet (transparent engine);
      2^32 cycles, and ABORT waits for the run to end.                      refused at start.                                     the check is in the program check
R4    The pass pin was undefined when a grant timeout left ports  high      PASS is 1 only when the run completed, every enabled  pending: see Test status
      untested, so a chip could boot on an untested SRAM.                   port was tested and no read failed.
R5    Fail counters counted the same fails again on every rerun.  medium    In stop-on-fail and rerun-and-skip modes only stored  not built yet (fail counters)
                                                                            records are counted; in normal mode every failing
                                                                            read is counted.
R6    If CONTINUE found the FIFO full, the first record at SKIP   high      Stop-on-fail stops at the first failing record at or  pending: see Test status
      was dropped, issue never stopped again and the rest of the            after SKIP, stored or not.
      group's fails were lost.
====  ==========================================================  ========  ====================================================  =====================================
