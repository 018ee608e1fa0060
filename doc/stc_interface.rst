.. ===========================================================================
.. stc_interface.rst : Astoria-STC datasheet and specification
.. ===========================================================================

####################################
Astoria-STC interface specification
####################################

.. sectnum::

.. contents::
   :depth: 2

Design
======

Astoria-STC is a self-test controller. It starts the chip's built-in
self-test engines in a fixed order at power-on and repeats a field schedule
in gaps that the functional system grants. Each engine is driven through
three pins: a start level that the block raises, and the done and pass
levels that the engine returns. Astoria-MBIST and Astoria-LBIST attach
through their ``por_start``, ``done`` and ``pass`` pins as they are.

A schedule is a range of entries of a 16-entry step table. A step names the
engines that run together in it (a bit mask), a timeout, a critical flag and
a stop-on-fail flag. The power-on schedule and the field schedule are two
ranges of the same table. Every step is guarded by a watchdog. The result of
every step and the outcome of every engine are kept in registers, and two
sticky fault outputs report failed steps to the safety manager.

The power-on schedule runs once per reset, when ``por_go`` is seen high.
``sys_release`` stays low until it has ended and then lets the functional
system go. A field schedule is requested by a keyed START command or by the
period timer. It first asks the system for a hold through ``sys_hold_req``
and ``sys_hold_ack``, runs its steps once the hold is granted, and then
drops the request.

The block has one clock, ``clk`` (96 MHz), and one active-low reset,
``rst_n``, asserted asynchronously and released through the reset
synchronizer wrapper. ``eng_done``, ``eng_pass``, ``sys_hold_ack`` and
``por_go`` pass the two-flop synchronizer wrapper, so engines and the system
may run on other clocks. Every other input is synchronous to ``clk``.

The block is usable alone. Its top module is ``ast_stc``, its file list is
``rtl/stc/ast_stc.f``, and its register header is ``sw/ast_stc_regs.h``.

Configuration
=============

The include file ``ast_stc_cfg.vh`` holds the configuration rows, and the
top parameter CONFIG selects one. A row gives the constants below and the
reset value of every setting (section `Registers`_).

==========  ==============  ===================================================
Value       Range           Meaning
==========  ==============  ===================================================
NE          1 to 16         engines
G           4 to 64         start low time between two runs of an engine, and
                            the step overhead, in cycles
ACCEPT      4 to 255        accept window, in cycles
SLOWEST     1 to 62         period of the slowest engine's clock, in ``clk``
                            cycles, rounded up
LATENCY     1 to 250        longest engine start latency: cycles from a start
                            rise at the engine's pin to its ``done`` falling
                            at its pin, the engine's own synchronizer included
==========  ==============  ===================================================

A row is refused at elaboration, with an instance of the missing module
``ast_stc_config_row_breaks_a_limit`` that names the fault, unless all of
the following hold.

* Every constant is in its range, and G is at least SLOWEST + 2, so that
  every engine's synchronizer and edge detector see a start low.
* ACCEPT is at least LATENCY + 3.
* The reset SHIFT is at most 20, and the reset HOLD_WAIT is not 0.
* Both reset ranges have first at most last.
* Every step of both reset ranges names at least one engine below NE, and
  its timeout ``TIMEOUT x 2^SHIFT`` is at least ACCEPT + G.

The rows are these.

======  ========  ==  ==  ======  =======  =======  ===============================
CONFIG  Name      NE  G   ACCEPT  SLOWEST  LATENCY  Use
======  ========  ==  ==  ======  =======  =======  ===============================
0       PROD      5   4   16      1        6        radar transceiver
1       MINIMAL   1   4   8       1        3        one engine
2       WIDE      16  4   16      1        6        sixteen engines
3       TEST      4   4   8       1        3        main test row
4       SLOW      2   10  24      8        16       an engine at one eighth of clk
5       TIMER     2   4   8       1        3        period timer on from reset
6       OVERSIZE  17  4   16      1        6        NE above 16, refused
======  ========  ==  ==  ======  =======  =======  ===============================

The reset settings of the rows are these. Steps outside both ranges reset
to 0 (no engine, TIMEOUT 0).

========  =========  ===========  =====  ============  ========  =========
Row       POR range  Field range  SHIFT  PERIOD        PERIODIC  HOLD_WAIT
========  =========  ===========  =====  ============  ========  =========
PROD      0 to 2     3 to 3       10     96,000,000    0         9,600
MINIMAL   0 to 0     1 to 1       0      1,000         0         16
WIDE      0 to 1     2 to 2       4      5,000         0         32
TEST      0 to 2     3 to 4       0      500           0         20
SLOW      0 to 1     2 to 2       0      2,000         0         40
TIMER     0 to 0     1 to 1       0      300           1         12
========  =========  ===========  =====  ============  ========  =========

The reset step entries of the rows are these (engine mask in hexadecimal,
C critical, S stop-on-fail).

========  ====  ========  =======  =====
Row       Step  ENGINES   TIMEOUT  Flags
========  ====  ========  =======  =====
PROD      0     0003      700      C
PROD      1     000C      2,000    C
PROD      2     0010      2,200    C
PROD      3     0003      700
MINIMAL   0     0001      64       C
MINIMAL   1     0001      64
WIDE      0     00FF      256      C
WIDE      1     FF00      256      C
WIDE      2     FFFF      256
TEST      0     0003      200      C
TEST      1     0004      200      C S
TEST      2     0008      200      C
TEST      3     0001      200
TEST      4     0006      200      S
SLOW      0     0001      400      C
SLOW      1     0003      400      C
SLOW      2     0001      400
TIMER     0     0003      100      C
TIMER     1     0003      100
========  ====  ========  =======  =====

In the production row engines 0 to 3 are the memory BIST clusters (ADC
capture buffers, FFT working memory, processor TCM, DMA staging buffers) and
engine 4 is the logic BIST. Its timeouts cover each engine's longest
power-on run with a margin of at least two. The runs below are the power-on
March C- of every group of a cluster (ten operations a word) and the logic
BIST's production run length, each rounded up to the next thousand cycles
to cover hold handshakes and fills.

=====  ==============  ============  ==========================  ======
Step   Engines         Longest run   Timeout (cycles)            Margin
=====  ==============  ============  ==========================  ======
0      clusters 0, 1   328,000       700 x 1,024 = 716,800       2.19
1      clusters 2, 3   984,000       2,000 x 1,024 = 2,048,000   2.08
2      logic BIST      1,082,000     2,200 x 1,024 = 2,252,800   2.08
3      clusters 0, 1   328,000       716,800                     2.19
=====  ==============  ============  ==========================  ======

Pins
====

The top-level ports are these. Every output is driven by a register, except
``prdata``, ``pslverr`` and ``pready``.

===============  ===  =====  ====================================================
Port             Dir  Width  Meaning
===============  ===  =====  ====================================================
clk              in   1      clock, 96 MHz
rst_n            in   1      asynchronous reset, active low
psel             in   1      APB4 select
penable          in   1      APB4 enable
pwrite           in   1      APB4 write
paddr            in   8      APB4 byte address
pwdata           in   32     APB4 write data
pstrb            in   4      APB4 write strobes
pprot            in   3      APB4 protection, ignored
prdata           out  32     APB4 read data
pready           out  1      APB4 ready, low while the block is in reset
pslverr          out  1      APB4 error
por_go           in   1      power-on schedule request, a level, asynchronous
eng_start        out  NE     engine start levels
eng_done         in   NE     engine done levels, asynchronous
eng_pass         in   NE     engine pass levels, asynchronous
sys_release      out  1      functional system released after power-on
sys_hold_req     out  1      hold request to the functional system
sys_hold_ack     in   1      hold granted by the functional system, asynchronous
done             out  1      the last schedule ended (STATUS.DONE)
pass             out  1      the last schedule passed (STATUS.PASS)
fault_crit       out  1      sticky: a critical step failed or was not run
fault_noncrit    out  1      sticky: a non-critical fault
irq              out  1      interrupt, a level
===============  ===  =====  ====================================================

Timing conventions
==================

Edges are rising edges of ``clk``. A register written at edge t shows its
new value from edge t. Cycle t is the clock period that ends at edge t, so
an input sampled at edge t is the value driven in cycle t, and an output
set at edge t is seen in cycle t + 1.

An asynchronous input is seen at edge t when the synchronizer gives it in
cycle t, which is the value sampled at the pin at edge t - 2. Below, D(t),
P(t) and A(t) are ``eng_done``, ``eng_pass`` and ``sys_hold_ack`` seen at
edge t. A seen rise at t is D(t) = 1 with D(t - 1) = 0.

Registers
=========

The registers are 32 bits wide at word-aligned byte addresses. Bits outside
a register's fields read 0 and ignore writes. A read of CTRL returns 0.

========  ==========  ====  ==================================================
Address   Name        Type  Contents
========  ==========  ====  ==================================================
0x00      CTRL        W     keyed commands
0x04      STATUS      R     schedule status and sticky flags
0x08      SCHED       RW    ranges, SHIFT, PERIODIC, interrupt enables
0x0C      PERIOD      RW    field period [31:0], in cycles
0x10      HOLD_WAIT   RW    hold wait [23:0], in cycles
0x14      RESULTS     R     step results, 2 bits a step
0x18      HUNG        R     hung mask [NE-1:0]
0x1C      COUNTS      R     FIELD_RUNS [15:0], MISSED [31:16]
0x20      OUTCOME_LO  R     outcomes of engines 0 to 7, 4 bits each
0x24      OUTCOME_HI  R     outcomes of engines 8 to 15, 4 bits each
0x28      CONFIG      R     NE [4:0], G [15:8], ACCEPT [23:16]
0x40+4i   STEP i      RW    step entry i, for i from 0 to 15
========  ==========  ====  ==================================================

The settings are SCHED (its writable fields), PERIOD, HOLD_WAIT and the 16
step entries. They reset to the row's values.

CTRL
----

A CTRL write acts only when its KEY field holds the key value 0xC35A. The
command bits are these.

======  ======  ================================================================
Bit     Name    Action when written as 1 with the key
======  ======  ================================================================
0       START   request a field schedule
1       ABORT   end the schedule in progress early
2       CLEAR   clear the sticky flags and both fault outputs
3       LOCK    make every setting read-only until reset
4       STOP    clear PERIODIC, so the period timer makes no further request
31:16   KEY     must be 0xC35A
======  ======  ================================================================

SCHED
-----

==========  ===========  ====  ==================================================
Bits        Field        Type  Meaning
==========  ===========  ====  ==================================================
3:0         FIELD_FIRST  RW    first step of the field schedule
7:4         FIELD_LAST   RW    last step of the field schedule
11:8        POR_FIRST    R     first step of the power-on schedule, row value
15:12       POR_LAST     R     last step of the power-on schedule, row value
20:16       SHIFT        RW    timeout scale, 0 to 20; reads return the written
                                 value, and larger values act as 20
24          PERIODIC     RW    period timer on
28          END_IE       RW    irq enable of END
29          MISSED_IE    RW    irq enable of MISSED
==========  ===========  ====  ==================================================

STEP i
------

======  ========  ==========================================================
Bits    Field     Meaning
======  ========  ==========================================================
15:0    ENGINES   engines of the step; bits at or above NE read 0
27:16   TIMEOUT   watchdog, in units of 2^SHIFT cycles
28      CRIT      critical step
29      SOF       stop-on-fail
======  ========  ==========================================================

A step is valid when ENGINES is not 0 and ``TIMEOUT x 2^SHIFT`` is at least
ACCEPT + G. The access unit keeps two valid bits per step, updated at the
edge of every write to the entry and, for all 16 steps, of every write to
SCHED, so the range check at a request is a masked AND of 16 bits.

STATUS
------

======  =============  ==========================================================
Bits    Name           Meaning
======  =============  ==========================================================
0       BUSY           a schedule was taken and has not ended
1       FIELD          the current or last request was for a field schedule
2       DONE           the last schedule or request ended (the ``done`` pin)
3       PASS           the last schedule passed (the ``pass`` pin)
4       ABORTED        the last schedule was ended by ABORT
5       REFUSED        the last field request was refused by the range check
6       NO_GRANT       the last field schedule ended without a hold grant
7       RELEASED       ``sys_release``
11:8    STEP           step in progress, or the last step reached
14:12   CAUSE          refusal cause, 0 when not refused
15      LOCKED         LOCK was written
16      END            sticky: a schedule or request ended
17      MISSED         sticky: a field window was missed
18      START_IGNORED  sticky: a START came while busy or before release
19      WRITE_LOCKED   sticky: a setting write was refused
20      KEY_ERROR      sticky: a CTRL write without the key
21      ACK_DROP       sticky: ``sys_hold_ack`` fell during a field schedule
22      FAULT_CRIT     the ``fault_crit`` pin
23      FAULT_NONCRIT  the ``fault_noncrit`` pin
======  =============  ==========================================================

The sticky flags and the fault outputs are cleared only by CLEAR and by
reset. A flag or fault set at the edge of a CLEAR stays set.

The refusal causes are these. The lowest code that applies is reported.

====  ============  ============================================================
Code  Name          Cause
====  ============  ============================================================
1     RANGE         FIELD_FIRST above FIELD_LAST
2     NO_ENGINE     a step of the range has no engine
3     SHORT         a step of the range has a timeout below ACCEPT + G
4     NO_WAIT       HOLD_WAIT is 0
====  ============  ============================================================

Results and outcomes
--------------------

RESULTS holds the result of step i in bits 2i + 1 to 2i. Every step reads
NOT_RUN from the edge at which a schedule is taken until the step's result
is written.

====  ========  ==============================================================
Code  Result    Meaning
====  ========  ==============================================================
0     NOT_RUN   the step did not run in the last schedule
1     PASS      every engine of the step passed
2     FAIL      an engine gave FAIL, BUSY, REFUSED or HUNG, and none TIMEOUT
3     TIMEOUT   the step's watchdog expired
====  ========  ==============================================================

OUTCOME_LO and OUTCOME_HI hold, in bits 4j + 2 to 4j, the outcome of
engine j in the last step that named it (OUTCOME_HI for j from 8). Engines
at or above NE read 0.

====  ========  ==============================================================
Code  Outcome   Meaning
====  ========  ==============================================================
0     NONE      not named in a step since reset
1     PASS      accepted, ended with pass high
2     FAIL      accepted, ended with pass low
3     BUSY      done low at the start edge after it was seen high before
4     REFUSED   done not seen low at the end of the accept window
5     TIMEOUT   no outcome when the step's watchdog expired
6     HUNG      the engine was hung at the start edge
====  ========  ==============================================================

COUNTS holds two 16-bit counters that stop at 0xFFFF and are cleared only by
reset. FIELD_RUNS counts hold grants, MISSED counts missed field windows
(section `Field schedule`_). A hold window missed at the edge of a timer
request that is not taken counts two.

APB access
==========

The slave has no wait states. ``pready`` is high whenever the block is out of
reset. An access completes at its access edge (``psel``, ``penable`` and
``pready`` high). A read returns the register value held in the access
cycle. ``prdata`` and ``pslverr`` are meaningful in the access cycle only,
and ``prdata`` is 0 otherwise. Reads of mapped addresses are always
accepted, and ``pstrb`` is ignored on reads.

An access gets ``pslverr`` and changes nothing in the following cases. When
several apply, the first in this list decides, and only its flag is set.

* The address is not in the map, or a write is to a read-only register.
* A write has ``pstrb`` other than 4'b1111.
* A CTRL write whose KEY field is not the key. KEY_ERROR and
  ``fault_noncrit`` are set, because a runaway program is a fault.
* A write to a setting while LOCKED or BUSY is set, while RELEASED is clear,
  or at an edge at which a timer request is taken (section `Requests`_).
  WRITE_LOCKED is set. The sequencer reads the table during a schedule, and
  the power-on schedule runs from the row's values.

A keyed CTRL write with START at an edge at which the START is not taken
gets ``pslverr`` and sets START_IGNORED. A keyed CTRL write with STOP while
LOCKED is set gets ``pslverr`` and sets WRITE_LOCKED, and PERIODIC stays
set. In both cases the other command bits still act, and a write that is
refused for both START and STOP sets START_IGNORED and WRITE_LOCKED with
one ``pslverr``. LOCKED is taken as it was before the access edge, so a
STOP written together with LOCK acts. STOP is not refused
while BUSY is set or before release, so software can always end periodic
field tests, however short PERIOD is. A timer request at the edge of a STOP
is still made, and none after it.
A keyed CTRL write acts at its access edge x, every command bit in the same
edge. ABORT while no schedule is busy, and a command write with no command
bit, change nothing and get no error.

Engines
=======

Engine rules
------------

An engine attached to the block must keep these rules.

* A rising edge of its start pin starts a run, unless it is busy or refuses.
* An accepted run lowers ``done`` within LATENCY cycles of the start rise and
  keeps it low at least until the accept window has ended (ACCEPT cycles
  after the start edge, as seen through the block's synchronizer).
* At the end of a run ``done`` rises, and ``pass`` stays valid while
  ``done`` is high. An engine on ``clk`` may make ``pass`` valid up to one
  cycle after ``done`` rises. An engine on another clock must make ``pass``
  valid no later than ``done``, because the block's one cycle then covers
  the two synchronizers resolving a cycle apart.
* A refused start either keeps ``done`` high, or lowers it briefly and raises
  it again early enough that it is seen high at the end of the accept window.
* ``done`` is low from the engine's reset until its first run ends.

Astoria-MBIST and Astoria-LBIST keep these rules on their ``por_start``,
``done`` and ``pass`` pins.

Engine port
-----------

An engine port follows one engine and gives exactly one outcome for every
step that names the engine. Let s be the step's start edge and T =
``TIMEOUT x 2^SHIFT`` its timeout. SEEN is a flag of the port that is set
at every edge at which D is 1 and is cleared only by reset. HUNG is the
port's hung flag. The outcome is decided at an edge o as follows, and the
first rule that applies wins.

1. HUNG is set before s. The outcome is HUNG at o = s and the start does not
   rise.
2. D(s) = 0 and SEEN is set before s. The outcome is BUSY at o = s and the
   start does not rise. The engine is running a run that this block did
   not start.
3. D(s) = 0 and SEEN is clear. The run is accepted at once, at edge c = s.
   The engine has not run since its reset.
4. D(s) = 1. The run is accepted at c = s + ACCEPT if D(s + ACCEPT) = 0.
   Otherwise the outcome is REFUSED at o = s + ACCEPT.
5. After acceptance at c, let e be the first edge after c with D(e) = 1.
   The outcome is decided at o = e + 1 from P(e + 1): PASS if it is 1, FAIL
   if it is 0. Sampling pass one cycle after done allows the two
   synchronizers to resolve a cycle apart.
6. If no outcome was decided at an edge before s + T, the outcome is TIMEOUT
   at o = s + T. An outcome of rule 5 falling at s + T is a TIMEOUT.

In cases 3 to 6 ``eng_start`` rises at s and falls at o. The outcome code is
written to the engine's OUTCOME field at o.

A TIMEOUT sets HUNG at o if D(o) = 0, because the engine has no abort pin
and is left running. A done seen high at the timeout edge means that the run
has just ended, so HUNG is not set. HUNG clears at a later edge with a seen
rise of D, or at reset. A done level left high from an earlier run, or a
late done of the old run that is still high, never clears it.

Steps
=====

Step timing
-----------

A step k starts at its start edge s_k, at which ``eng_start`` rises for
every engine of the step whose outcome is not HUNG or BUSY. All starts of a
step rise at that one edge. The watchdog counts from s_k and expires at
exactly s_k + T.

Let o_k be the edge at which the step's last engine outcome is decided.
The step ends at f_k = o_k + 1, at which its result is written to RESULTS,
the fault outputs are set, and STEP moves on. If the schedule goes on, the
next step starts at

    s_(k+1) = o_k + G

so every start is low for at least G cycles between two runs, whatever
engines the two steps share. The step overhead is exactly G.

The step's result is the worst outcome of its engines: PASS if every engine
gave PASS, TIMEOUT if any gave TIMEOUT, and FAIL otherwise. A result other
than PASS sets ``fault_crit`` at f_k if the step is critical, and
``fault_noncrit`` otherwise.

The time D_k = o_k - s_k of a step is T if the watchdog expired, and
otherwise the largest of its engines' times: 0 for HUNG and BUSY, ACCEPT
for REFUSED, and R + 3 for PASS and FAIL, where R is the engine's run time,
the number of cycles from the start edge to the first edge after acceptance
at which ``done`` is sampled high at the pin.

Schedule walk
-------------

A schedule runs its steps from the first of its range to the last. It ends
at edge z when one of the following happens.

* The last step ends: z = f_last.
* A step with SOF set ends with a result other than PASS: z = f_k. The
  later steps of the range stay NOT_RUN.
* ABORT is written at edge x (section `ABORT`_).

STEP is set to the range's first step when a schedule is taken, and moves
to k + 1 at f_k only when the schedule goes on. It keeps k when the
schedule ends at f_k, and shows k + 1 when an ABORT ends the schedule in
the gap before step k + 1. A refused request leaves it unchanged.

At z, BUSY clears, DONE sets, END sets, and PASS is set only if every step
of the range ran and passed and the schedule was not aborted. If a
critical step of the range is left NOT_RUN by stop-on-fail or ABORT,
``fault_crit`` is set at z, because the safety manager must never see a
quiet end of a schedule whose critical tests did not run.

A schedule whose first step starts at s_0 = go + G, where go is the edge at
which it may start its steps (the power-on request edge, or the field
grant edge), and whose steps all run, ends at

    z = go + sum over k of (G + D_k) + 1.

This is the schedule-length formula that the tests check.

ABORT
-----

An ABORT written at x while BUSY is set starts no further step. Let s_k be
the start edge of the last step that started before x, and f_k its end.

* If no step started before x, or x is at or after f_k, the schedule ends at
  z = x. No start rises at x.
* Otherwise the engines that are running are followed to their outcomes or
  to the watchdog, the result is written at f_k, and the schedule ends at
  z = f_k.

ABORTED is set at z and PASS is low, and NO_GRANT stays clear. An ABORT at
the edge of a hold grant, or at a + HOLD_WAIT, wins: the schedule ends at
that edge, FIELD_RUNS and MISSED do not count, and no fault is set for the
window. An ABORT at the request edge itself finds BUSY clear and changes
nothing. A field schedule drops
``sys_hold_req`` at z. An aborted power-on schedule raises ``sys_release``
at z like any other.

Power-on schedule
=================

``por_go`` is a level. Its synchronized value is compared with an edge
register that resets to 0, so a ``por_go`` held high through the reset
release gives one request. The power-on request is taken at the first edge
p at which ``por_go`` is seen high after reset. If r is the first edge at
which ``rst_n`` is high, the block leaves reset at r + 1, the first access
edge is r + 2, and a ``por_go`` high through the release gives p = r + 4.

At p, BUSY sets, FIELD clears, DONE, PASS, ABORTED, REFUSED, NO_GRANT and
CAUSE clear, every step reads NOT_RUN, and STEP is POR_FIRST. The first
step starts at s_0 = p + G. The power-on range is not checked, because the
row check guarantees it. At its end z, ``sys_release`` rises and stays high
until reset, and RELEASED sets. Later ``por_go`` edges are ignored until the
next reset.

The integrator ties ``por_go`` to the scan network's ``repair_done`` when the
memories have repairs, or high.

Field schedule
==============

Requests
--------

A field request is made at edge a by a START taken at its access edge a, or
by the period timer. A request is taken only while RELEASED is set and BUSY
is clear. A START and a timer request at the same edge join, and one
schedule runs. A request that is not taken is not queued: a START sets
START_IGNORED and gets ``pslverr``, and a timer request increments MISSED
and sets the MISSED flag.

A taken request is checked against the field range and HOLD_WAIT in force
before a. If it is refused, nothing runs, and at a DONE sets, PASS clears,
REFUSED sets, CAUSE gives the cause, ABORTED and NO_GRANT clear, FIELD and
END set, ``fault_noncrit`` sets, and BUSY stays clear. RESULTS keeps its
values. The fault is set because a field schedule that can never run, for
example a bad range left under LOCK with PERIODIC set, must not stop the
field tests without a sign to the safety manager.

An accepted request sets BUSY and FIELD at a, clears DONE, PASS, ABORTED,
REFUSED, NO_GRANT and CAUSE, sets every step to NOT_RUN and sets STEP to
FIELD_FIRST.

Hold handshake
--------------

The hold wait is HOLD_WAIT cycles counted from the request edge a.
``sys_hold_req`` rises at the first edge h after a at which A(h) = 0, if h
is before a + HOLD_WAIT. The request never rises while the acknowledge of
the previous schedule is still seen high, so a stale acknowledge is never
taken for a new grant.

The hold is granted at the first edge g after h with A(g) = 1, if g is at
most a + HOLD_WAIT. Because A(h) = 0, the grant is always an acknowledge
rise seen after the request rose. At g, FIELD_RUNS increments, and the first
step starts at s_0 = g + G.

Without a grant by a + HOLD_WAIT, the window is missed at z = a + HOLD_WAIT:
``sys_hold_req`` falls, NO_GRANT, DONE and END set, PASS stays low, BUSY
clears, MISSED increments, the MISSED flag sets and ``fault_noncrit`` sets.
No step runs.

After the grant the system must keep ``sys_hold_ack`` high until
``sys_hold_req`` falls. A seen low of A at an edge after g up to z sets
ACK_DROP, and the schedule goes on, because engines cannot be stopped in a
run. ``sys_hold_req`` falls at the schedule's end z.

Period timer
------------

While PERIODIC is set the timer requests a field schedule at the edges
e0 + n x PERIOD for n = 1, 2, and so on, whatever the schedules take. e0 is
the edge of the write that sets PERIODIC from 0 to 1, or r + 1 for a row
whose PERIODIC resets to 1. A write that leaves PERIODIC at 1 does not
restart the timer, and a write that clears it stops the timer at its edge.
The interval after a request (or after e0) is the PERIOD in force just
after that edge, so a new PERIOD acts from the next request. A PERIOD of 0
gives an interval of 2^32 cycles.

Interrupt and faults
====================

``irq`` is high while END and END_IE, or MISSED and MISSED_IE, are both set.
It changes at the edge at which a flag or an enable changes.

``fault_crit`` and ``fault_noncrit`` are sticky levels for the safety
manager. They are set by the events below and by no other, so a timer
request that is not taken, for example, sets neither.

===============  ============================================================
Output           Set by
===============  ============================================================
fault_crit       a critical step ending with a result other than PASS; a
                 critical step of the range left NOT_RUN by stop-on-fail or
                 ABORT
fault_noncrit    a non-critical step ending with a result other than PASS;
                 a missed field window; a refused field request; a CTRL
                 write without the key
===============  ============================================================

Collisions
==========

Requests and writes that meet at one edge resolve as follows.

==============================================  ==============================================
Case                                            Outcome
==============================================  ==============================================
START and a timer request at one edge           one request, one schedule
Timer request taken and a setting write         the write gets ``pslverr``, WRITE_LOCKED
START or timer request while BUSY               not taken: START_IGNORED or MISSED
START or timer request before ``sys_release``   not taken: START_IGNORED or MISSED
START and ABORT in one write, idle              the START acts, the ABORT is ignored
START and ABORT in one write, busy              START_IGNORED, the ABORT acts
ABORT at the start edge of a step               no start rises, the schedule ends at that edge
ABORT at the end edge of a step                 the result is written, the schedule ends there
ABORT during the hold wait                      ends at x, ``sys_hold_req`` falls, no MISSED
ABORT at a + HOLD_WAIT without a grant          the ABORT wins: ABORTED, no MISSED, no fault for the window
Grant seen at a + HOLD_WAIT                     the grant wins
Outcome of rule 5 at s + T                      TIMEOUT
CLEAR and a fault or flag set at one edge       the fault or flag stays set
Setting write while LOCKED, BUSY or unreleased  ``pslverr``, WRITE_LOCKED
==============================================  ==============================================

Reset
=====

``rst_n`` low puts every register of the block at its reset value at once,
in every phase: every ``eng_start``, ``sys_hold_req``, ``done``, ``pass``,
``irq`` and both fault outputs fall, ``sys_release`` falls, the schedule is dropped, the
settings take the row's values, the sticky flags and counters clear, every
engine port forgets SEEN and HUNG, and every OUTCOME reads NONE. ``pready``
is low, so no APB transfer completes. The power-on schedule runs again when
``por_go`` is seen high (section `Power-on schedule`_).

The engines are not reset with the block. An engine still running when the
block is reset returns its old run's ``done`` to the new schedule, where it
is taken as that schedule's run if its done was low and never seen high.
The integration rule below avoids this.

Integration rules
=================

* Reset every engine with the block, so that a reset of the block never
  meets an engine in a run.
* Software must never start an engine that a schedule names. A run that the
  block did not start is reported BUSY when a step names its engine, which
  counts as a fail.
* Software that reconfigures a memory BIST named in the field schedule must
  restore its power-on configuration before it lets the engine go, because
  the memory BIST runs the configuration in force on ``por_start``.
* Tie ``por_go`` to the scan network's ``repair_done`` when memories are
  repaired, so the memory BIST never tests a memory before its repair is
  applied, or high otherwise.
* The functional system raises ``sys_hold_ack`` only when every memory of
  the field schedule's engines is free, keeps it high until
  ``sys_hold_req`` falls, and drops it afterwards.
* Choose PERIOD longer than the field schedule plus HOLD_WAIT and the time
  software needs between schedules. While a timer request is taken at
  nearly every edge, setting writes are refused, and only STOP, ABORT and
  reset end the field tests.
* Choose G at least the synchronizer depth of the slowest engine plus one of
  its clock periods, and ACCEPT at least that engine's start latency plus
  the block's synchronizer, as the row check demands.

Unit interfaces
===============

The units and their connections are fixed here, so that each can be built
and checked alone. All units take ``clk`` and the synchronized reset
``rst_n``. A control input named for an action (go, start, take, expire)
acts at the edge that ends the cycle in which it is high, and a pulse output
is high in the cycle that ends at the edge it names.

``ast_stc`` instantiates ``ast_reset_sync``, ``ast_sync`` for ``por_go`` and
for ``sys_hold_ack``, the access unit, the sequencer, the timers and NE
engine ports (``g_engine[j].u_engine``). ``pready`` is the synchronized
reset. The configuration check of section `Configuration`_ is made in the
top, from the row's values.

ast_stc_regs
------------

Parameters: NE, G, ACCEPT and the row's reset settings (RST_TABLE,
RST_SCHED, RST_PERIOD, RST_HOLD_WAIT).

===============  ===  =======  ====================================================
Port             Dir  Width    Meaning
===============  ===  =======  ====================================================
APB              in   .        psel, penable, pwrite, paddr, pwdata, pstrb, pprot
prdata           out  32       read data
pslverr          out  1        error
step_table       out  16 x 30  step entries, entry i in bits 30i + 29 to 30i
has_engine       out  16       per step: ENGINES is not 0
long_enough      out  16       per step: TIMEOUT x 2^SHIFT >= ACCEPT + G
field_first      out  4        FIELD_FIRST
field_last       out  4        FIELD_LAST
shift            out  5        SHIFT, at most 20
period           out  32       PERIOD
periodic         out  1        PERIODIC
periodic_set     out  1        pulse: a write sets PERIODIC from 0 to 1
hold_wait        out  24       HOLD_WAIT
end_ie           out  1        END_IE in force after this edge (the written value
                               in the cycle of a SCHED write)
missed_ie        out  1        MISSED_IE, likewise
cmd_start        out  1        pulse: keyed START at this access edge
cmd_abort        out  1        pulse: keyed ABORT
cmd_clear        out  1        pulse: keyed CLEAR
key_error        out  1        pulse: a CTRL write without the key
start_taken      in   1        the START of this edge is taken by the sequencer
timer_taken      in   1        a timer request is taken at this edge
busy             in   1        STATUS.BUSY
released         in   1        STATUS.RELEASED
status_seq       in   18       STATUS bits 14:0 and 23:21 from the sequencer
end_flag         in   1        STATUS.END
missed_flag      in   1        STATUS.MISSED
results          in   32       RESULTS
outcomes         in   NE x 3   engine outcome codes
hung             in   NE       hung masks of the engine ports
count_run        in   1        pulse: FIELD_RUNS increments
count_missed     in   2        MISSED increments by this value (0 to 2)
===============  ===  =======  ====================================================

The sticky flags START_IGNORED, WRITE_LOCKED and KEY_ERROR, LOCKED and the
counters are kept here. The commands are decoded from the APB inputs in the
access cycle, so they act at the access edge.

ast_stc_seq
-----------

Parameters: NE, G and the row's POR_FIRST and POR_LAST.

===============  ===  =======  ====================================================
Port             Dir  Width    Meaning
===============  ===  =======  ====================================================
por_seen         in   1        synchronized ``por_go``
ack_seen         in   1        synchronized ``sys_hold_ack``
settings         in   .        step_table, has_engine, long_enough, field_first,
                               field_last, hold_wait, end_ie, missed_ie
cmd_start        in   1        keyed START
cmd_abort        in   1        keyed ABORT
cmd_clear        in   1        keyed CLEAR
key_error        in   1        CTRL write without the key
start_taken      out  1        combinational: cmd_start is taken at this edge
timer_req        in   1        pulse: period timer request at this edge
timer_taken      out  1        combinational: timer_req is taken at this edge
hold_start       out  1        pulse: the hold wait starts, its count is from here
hold_expire      in   1        pulse: this edge is a + HOLD_WAIT
wd_start         out  1        pulse: this edge is a step start edge s
wd_timeout       out  12       TIMEOUT of the step, held while it runs
wd_expire        in   1        pulse: this edge is s + T
eng_go           out  1        pulse: this edge is a step start edge
eng_sel          out  NE       engines of the step, held while it runs
eng_running      in   NE       engine started in this step, outcome not decided
outcomes         in   NE x 3   engine outcome codes
status_seq       out  18       STATUS bits 14:0 and 23:21
end_flag         out  1        STATUS.END
missed_flag      out  1        STATUS.MISSED
results          out  32       RESULTS
count_run        out  1        pulse: a hold grant
count_missed     out  2        missed windows and timer requests not taken at this
                               edge (0 to 2)
sys_hold_req     out  1        register
sys_release      out  1        register
done, pass       out  1        registers
fault_crit       out  1        register
fault_noncrit    out  1        register
irq              out  1        register
===============  ===  =======  ====================================================

A step ends at the first edge after its start edge at which no engine of
the step is running (``eng_running`` all low in that cycle), which is
o_k + 1. Its result is the worst of the engines' outcome codes over
``eng_sel``. The next entry is read a cycle ahead of its use.

ast_stc_engine
--------------

Parameters: ACCEPT.

===============  ===  =====  ====================================================
Port             Dir  Width  Meaning
===============  ===  =====  ====================================================
eng_done         in   1      engine ``done`` pin, asynchronous
eng_pass         in   1      engine ``pass`` pin, asynchronous
go               in   1      pulse: a step starts at this edge
sel              in   1      the engine is in the step
expire           in   1      pulse: the step's watchdog expires at this edge
eng_start        out  1      start register
running          out  1      started in this step, outcome not decided
outcome          out  3      last outcome code, NONE from reset
hung             out  1      hung flag
seen             out  1      SEEN flag
done_seen        out  1      synchronized ``done``
===============  ===  =====  ====================================================

The port holds the ``done`` and ``pass`` synchronizers, the start register,
the accept window counter and the flags of section `Engine port`_.
``running`` rises at s in cases 3 to 6 and falls at o.

ast_stc_timer
-------------

Parameters: RST_PERIOD and RST_PERIODIC, the row's reset values, so that a
row whose PERIODIC resets to 1 has its first request at r + 1 + PERIOD.

===============  ===  =====  ====================================================
Port             Dir  Width  Meaning
===============  ===  =====  ====================================================
shift            in   5      SHIFT
wd_start         in   1      pulse: a step starts at this edge
wd_timeout       in   12     TIMEOUT of the step
wd_expire        out  1      pulse: this edge is s + TIMEOUT x 2^SHIFT
period           in   32     PERIOD
periodic         in   1      PERIODIC
periodic_set     in   1      pulse: PERIODIC set from 0 to 1 at this edge
timer_req        out  1      pulse: period timer request at this edge
hold_start       in   1      pulse: a hold wait starts at this edge
hold_wait        in   24     HOLD_WAIT
hold_expire      out  1      pulse: this edge is the hold wait's last
===============  ===  =====  ====================================================

The watchdog's prescaler is cleared at the step's start edge and counts
2^SHIFT cycles a tick; the tick counter is compared with the registered
TIMEOUT. The period counter is reloaded at every request. ``wd_expire`` and
the request flop behind ``timer_req`` are registers, so the sequencer's
timing paths start at flops. ``timer_req`` is that flop gated by
``periodic``, so a write that clears PERIODIC stops a request at its own
edge. The timer has no stop input: an expiry may still come after its step
ended or its hold was granted, and the engine ports and the sequencer ignore
it then.

Budgets
=======

The block meets the budgets below.

===================  =================================================
Budget               Figure
===================  =================================================
Clock                96 MHz at the slow corner in synthesis
Step overhead        exactly G cycles from o_k to s_(k+1)
Watchdog             exactly TIMEOUT x 2^SHIFT cycles after s
Period               a request exactly every PERIOD cycles
Hold wait            exactly HOLD_WAIT cycles from the request edge
Start low time       at least G cycles between two runs of an engine
===================  =================================================
