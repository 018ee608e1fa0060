.. ===========================================================================
.. lbist_test_plan.rst : Astoria-LBIST testbench, case files and test list
.. ===========================================================================

##########################
Astoria-LBIST test plan
##########################

.. sectnum::

.. contents::
   :local:
   :depth: 1

Testbench
=========

The top-level testbench ``tb_lbist`` instantiates ``ast_lbist`` at one
configuration row, ``ast_lbist_occ`` and a behavioural core clocked by the
clock controller's output. A test is a case folder written by the reference
model (``dv/lbist/model``). The testbench drives the folder's stimulus, and
compares every output pin in every cycle, and every APB read, with the
model's values. A cycle watchdog ends a run that passes its last stimulus
cycle by more than a set margin. The testbench prints ``TEST PASSED`` only if
it compared at least one cycle and found no mismatch.

Every test runs in the simulator and under Verilator, each from a random
initial state of the design's registers and of the core's flops.

The inputs of cycle t are driven at the falling edge inside cycle t, and the
outputs of cycle t are compared one time unit later. A reset asserted in
cycle t therefore shows in the outputs of cycle t.

Every case drives ``rst_n`` low in cycle 1. In a random start state the
reset synchronizer's output can already be low, and then the units'
asynchronous resets see no falling edge. The testbench therefore gives one
clock edge before cycle 1 with ``rst_n`` at its cycle 1 level, and the model
counts it as part of the reset.

Testbench core
==============

The core has CH chains of given, unequal lengths. Each flop has a capture
function of up to two flops of any chain, or is an X source. At a clock
pulse with ``scan_en`` high the chains shift (section Chains of the interface
specification). At a pulse with ``scan_en`` low every flop takes its capture
function of the flop values from before the pulse, all at once.

==  ======  =====================================
Op  Name    Value captured
==  ======  =====================================
0   BUF     a
1   INV     not a
2   AND     a and b
3   OR      a or b
4   XOR     a xor b
5   NAND    not (a and b)
6   NOR     not (a or b)
7   XNOR    not (a xor b)
8   XSRC    an unknown value
==  ======  =====================================

An X source takes a new value at every capture pulse. In a random-X run the
value is drawn from the testbench's generator, seeded by the case. In a
four-state X run (simulator only) it is ``1'bx``.

Faults act on a flop's capture function only, never on a shift.

* Stuck-at 0 or 1: the flop captures the stuck value at every capture
  pulse.
* Slow-to-rise or slow-to-fall transition: at capture pulse j >= 2 of a
  capture sequence, if the function's value rose (slow-to-rise) or fell
  (slow-to-fall) between the values before pulse j - 1 and before pulse j,
  the flop captures the value from before pulse j - 1. The first pulse of
  a sequence is unaffected, so P = 1 never detects a transition fault.

A capture sequence is the run of capture pulses since the last shift pulse,
and its pulses count from 1. A fault acts from the cycle of its ``fault``
line on and is never removed.

Standard core
-------------

Each test row has a standard core, drawn by the reference model from a fixed
seed of the row. Its chain lengths are unequal, the longest chain has exactly
LCHAIN flops, and on ONEFLOP every chain has one flop. Every capture op
except XSRC is used, and one input in four comes from the flop's own chain,
the others from any chain, so that an error spreads across chains at the
next capture pulse. The GOLDEN reset value of a test row is the model's
signature of the row's power-on run on this core.

A test that needs X sources turns flops of the standard core into X sources.
Every other flop that read such a flop is rewired to a flop that is not an X
source, unless the test places an X reader on purpose. The X spread core has
one X source in chain 1 and one BUF reader of it in chain 2, and nothing
reads that reader, so at P = 1 only chain 1 can hold an X after the last
pulse and at P = 2 chains 1 and 2 can.

X list
------

The model lists the chains that can hold an unknown value after the last
pulse of a capture sequence of P pulses. An X source is unknown after every
pulse, and a flop is unknown after a pulse when its function reads a flop
that could be unknown before that pulse. The list is structural, so it holds
whatever values were loaded, and it is the list of chains to mask.

Case files
==========

A case folder holds three text files. Numbers are decimal except where
marked hex. Cycle t is the clock period that ends at rising edge t, and the
first rising edge of the run is edge 1.

core.txt
--------

::

   chains <CH>
   chain <c> <length>                           (one line per chain)
   flop <c> <i> <op> <a_chain> <a_flop> <b_chain> <b_flop>

Every flop of every chain has one ``flop`` line. Unused inputs are 0 0.
The chain lines come before the flop lines.

stim.txt
--------

One command per line, ``<cycle> <command> <arguments>``, in cycle order. An
input set for cycle t is driven from the falling edge inside cycle t and
holds until changed.

================================================  ========================================
Command                                           Meaning
================================================  ========================================
``rst <level>``                                   ``rst_n``
``por <level>``                                   ``por_start``
``ch <valid> <word hex>``                         ``ch_in_valid`` and ``ch_in``
``func <level>``                                  the core's functional clock enable
``apbw <addr hex> <data hex> <strb> <pslverr>``   APB write whose access edge is <cycle>,
                                                  set up in the cycle before
``apbr <addr hex> <data hex> <pslverr>``          APB read, prdata and pslverr checked at
                                                  the access edge <cycle>
``apbsave <addr hex> <slot>``                     read and keep the value in a slot
``apbdiffer <addr hex> <slot>``                   read and require a value different from
                                                  the slot's
``fault <kind> <c> <i>``                          kind sa0, sa1, str or stf
``xseed <seed>``                                  reseed the X source generator
``xmode <rand|x>``                                X sources random or ``1'bx``
``flop <c> <i> <value>``                          require core flop (c, i) to hold the
                                                  value in cycle <cycle>
``end``                                           last cycle of the test
================================================  ========================================

The file starts in cycle 1 with ``rst 0`` and the first value of every other
input. Addresses are two hex digits and data eight. The strobe ``<strb>`` is
decimal, so a full write has 15. The access edges of two APB commands are at
least two cycles apart, and no APB command falls in a cycle in which
``pready`` is low. A flop value is 0 or 1. A read that gets ``pslverr``
expects ``prdata`` of 0.

expect.txt
----------

One line for cycle 1 and one for every cycle in which an output changes::

   <cycle> <test_mode> <scan_en> <core_clk_en> <done> <pass> <pready>
           <ch_out_valid> <ch_out hex> <ch_out_xmask hex> <chain_si hex>

The testbench compares the outputs of every cycle with the latest line at or
before it. A set bit of ``ch_out_xmask`` marks an output bit that the model
gives as unknown, which is compared only in four-state runs, where it must be
``x``. ``ch_out`` and ``ch_out_xmask`` have ceil(K / 4) hex digits and
``chain_si`` has ceil(CH / 4), with chain c at bit c. No line comes after the
cycle of the ``end`` line.

Reference model
===============

The reference model in ``dv/lbist/model`` is a cycle model of the block, the
clock controller and the testbench core. ``gen_case.py --test NAME --config
ROW --out DIR`` writes the three case files of a scenario, and the rows are
read from the committed configuration include. A scenario fails to generate
when a check of its own fails, for example a run length that differs from
the formula, a fault that leaves the signature unchanged or a GOLDEN reset
value that is not the model's.

Where the interface specification leaves a detail open, the model takes the
readings below. A test depends on one of them only where the table says so.

======================================  =====================================
Situation                               Model
======================================  =====================================
Address with paddr[1:0] not 0           outside the map
ABORT accepted in the final exit        ABORTED set, PASS and FAIL low at
                                        the done edge (random_<row>)
PATTERN after an ABORT that takes       no further increment (abort_capture,
effect                                  abort_load, random_<row>)
Write at an accepted por_start rise     COLLISION, whatever the address
with another error
OVERRUN                                 set at the decision edge of the
                                        dropped word (random_<row>)
Signature with unknown bits (random-X   a mismatch with GOLDEN when at least
run)                                    24 bits are unknown, otherwise the
                                        case is not generated
======================================  =====================================

The last reading assumes that the testbench's X draws make a match with
GOLDEN as unlikely as aliasing, and ``apbdiffer`` after two runs with
different X seeds rests on the same assumption.

Top-level tests
===============

The tests of ``dv/lbist/tb/tests.mk`` are these. Each starts with a reset
and checks every STATUS, MISR, PRPG and PATTERN read against the model.

======================  ==========  =========================================
Test                    Row         Content
======================  ==========  =========================================
good_<row>              each        good core passes with the run length of
                                    the formula (N = 2 on LARGE)
selftest_prod           PROD        N = 3 with every setting written,
                                    PASS and the model's MISR
selftest_prod_fail      PROD        as selftest_prod with GOLDEN one bit
                                    off, FAIL and the model's MISR
shift_delay             SMALL       D = 1, 2 and 16
capture_setup           SMALL       S = 1 and 15
capture_pulses          SMALL       P = 1 to 4
patterns_one            SMALL       N = 1
patterns_many           MINIMAL     N = 1000
load_lchain             SMALL       L = LCHAIN on unequal chains from a
                                    random start, then L above LCHAIN
load_oneflop            ONEFLOP     L = 1
reads_during_run        SMALL       MISR, PRPG, PATTERN and STATUS read in
                                    every phase
selftest_ch_out         SMALL       ch_out with masked chains and D = 3
stuck_<row>             each        one stuck-at fault, FAIL with the
                                    model's signature, the stuck flop's
                                    value after the first capture
transition_rise, _fall  SMALL       missed at P = 1, caught at P = 2
two_chain_errors        SMALL       two chains fail once, three shifts
                                    apart, in the only pattern
x_masked                SMALL       X sources masked, two X seeds
x_spread_masked         SMALL       P = 2, both chains of the X list
                                    masked
x_spread_unmasked       SMALL       P = 2, only the P = 1 list masked,
                                    signatures of two X seeds differ
x_fourstate_masked      SMALL       four-state X, masked
x_fourstate_unmasked    SMALL       four-state X on ``ch_out``
regs_<row>              three rows  register map, fields, pslverr
refuse_causes           SMALL       causes 1 to 7, combined causes, SEED
                                    = 0 in compression mode
refuse_short_load       SMALL       L below LCHAIN refused
write_before_start      SMALL       settings write two cycles before
                                    START
busy_writes             SMALL       START, por_start and settings writes
                                    while busy, CLEAR
por_release             SMALL       por_start high through reset release
por_after_writes        SMALL       por_start after software settings
por_collision           SMALL       por_start rise at a START, a settings
                                    write and a CLEAR
abort_load, _capture,   SMALL       ABORT in a load, a capture sequence,
_entry, _exit                       the entry and the final exit
reset_load, _capture    SMALL       rst_n in a load and in a capture
                                    sequence, access at r + 2
golden_<row>            each        power-on run passes with the row's
                                    GOLDEN
======================  ==========  =========================================

The two four-state tests run in the simulator only.

Random regression
=================

The tests of ``dv/lbist/tb/tests_random.mk`` run the scenario
``random_regression`` of ``dv/lbist/model/scenarios_random.py`` from a fixed
seed. The list gives the scenario as ``LBIST_SCENARIO_<test>`` and the seed
as ``LBIST_SEED_<test>``, which reaches the case generator as ``--seed``. A
test is a series of runs on one row in both modes, and the model writes its
case as for a directed test, so every pin is compared in every cycle and
every read is checked.

The tests and their seeds are these.

================  ========  =====
Test              Row       Seed
================  ========  =====
random_prod_1     PROD      1
random_prod_2     PROD      2
random_small_1    SMALL     1
random_small_2    SMALL     2
random_oneflop_1  ONEFLOP   1
random_e8_1       E8        1
random_large_1    LARGE     1
================  ========  =====

Settings
--------

Each run draws its settings from the following ranges. A run that the
run-length formula puts above the row's budget (4,000 cycles, 9,000 on PROD
and 12,000 on LARGE) has D halved and then N lowered until it fits or both
reach 1.

==========  ==================================================================
Setting     Draw
==========  ==================================================================
N           1 to 8, 1 to 3 on PROD, 1 to 4 on LARGE
L           LCHAIN, LMAX or uniform between them
D           1 to 16, with 1, 2, 3 and 16 drawn more often
I           0 to 15
S           1 to 15, with 1 to 4 drawn more often
P           1 to 4
SEED        any non-zero value, and 0 in one compression run in five
GOLDEN      the model's signature in seven of ten self-test runs planned to
            complete, otherwise random
CHAIN_MASK  no chain, every chain, or each chain with probability 0.1 or 0.5,
            with random bits above CH
==========  ==================================================================

The registers are written in random order, each that changes and others at
random, with random bits outside the fields in three writes of ten. A
refused run takes legal settings and then puts one or two fields out of
range, for any cause from 1 to 7 that the row and the mode allow.

Events
------

Each run is followed by random accesses, at a rate drawn per run, and is
ended as drawn. The events are these.

=====================  =======================================================
Event                  Draw
=====================  =======================================================
START                  CTRL with START and MODE, sometimes with CLEAR or with
                       an ABORT bit that the start ignores
Run end                completion, ABORT or ``rst_n``, in the entry, at shift j
                       of load k, in the capture sequence of load k, in the
                       exit, at the done edge or up to 3 cycles after it
ABORT                  a CTRL write with ABORT, sometimes with CLEAR, or with
                       START while BUSY, so the START is ignored and the ABORT
                       acts
``rst_n``              low for 1 to 4 cycles, then an access at r + 2 (a read,
                       a settings write or an access that gets ``pslverr``)
``por_start``          a rise while idle, alone, with a write at a (COLLISION),
                       with a read at a or with an ABORT at a + 1, a rise while
                       BUSY (START_IGNORED), and a level held high through one
                       reset release in five
Accesses in a run      reads of every register and of unmapped addresses,
                       settings writes (WRITE_LOCKED), START (START_IGNORED),
                       CLEAR, writes to read-only and unmapped addresses and
                       writes with a partial strobe
Accesses between runs  reads, accesses that get ``pslverr``, and CLEAR, ABORT
                       and empty CTRL writes
Channel words          words in a compression window with gaps in none, one
                       or four cycles of ten and bursts of 3 to 20 idle
                       cycles, stray words outside the windows, which set
                       OVERRUN, and words in self-test runs and between runs,
                       which are ignored
``func_clk_en``        high in none, one or five cycles of ten, and ignored
                       in test mode
=====================  =======================================================

The power-on run of PROD is over a million cycles long, so on PROD a run
started by ``por_start`` is always ended by ABORT or ``rst_n`` in its entry,
its first load or its first capture sequence, and no reset release there has
``por_start`` high. Words are sent only where the model's run would take
them or as deliberate strays, and a write never meets an accepted
``por_start`` rise unless it is the planned COLLISION write, so no test
depends on the reading for such a write with another error.

Plan and checks
---------------

A test plans each of six kinds at least once: a completed self-test run, a
completed compression run, an ABORT, an ``rst_n``, a refused START and a
``por_start`` rise. It adds 30 kinds drawn at random, 4 on PROD and 6 on
LARGE, and shuffles the plan. A planned ABORT falls in the entry, a load, a
capture sequence or the exit, and a planned ``rst_n`` falls there or between
runs. The case is not generated when a kind did not take place, for example
an ABORT that did not act.

The scenario also checks the model against the run tables. A self-test run
that was not aborted must end at the edge given by the run-length formula,
with PASS exactly when GOLDEN equals its signature. A compression run must
leave the MISR at its cleared value, and give N L compactor words when it
was not aborted. An aborted run must end S + 1 edges after its exit edge.

Netlist runs
============

``make gate-lbist`` synthesizes the production row and runs compress_prod,
selftest_prod and selftest_prod_fail on its netlist, with the kit's cell
models and without timing. Every cell starts unknown. The clock controller
stays in RTL, and the bound checkers are left out because they name RTL
units. The model writes the case files as for the RTL runs, so every pin in
every cycle and every read is compared. A run also fails if the design's
outputs were known at time 0, because only a start from unknown values shows
that the reset sets every output.

Cover points
============

The features that the tests must reach are cover properties in the cover
modules of ``dv/lbist/cov``, bound to ``ast_lbist_regs`` and
``ast_lbist_ctrl``. They read the units' ports only. The settings check is
computed again in the register cover module from the settings held in the
cycle after a START, and the run controller's cover module follows a run
from ``run_go``, ``chain_load``, ``core_clk_en`` and ``scan_en``. An input
of cycle b + 1 (``abort_req``, ``overrun``) is placed against the shifts and
capture pulses enabled at or before edge b.

A load is in progress from its first shift until its L-th. A capture
sequence lasts from the last shift of load k <= N to the enable edge of its
last pulse, and the exit follows the last shift of load N + 1. A word gap is
a cycle without a channel word in an open window that has taken at least one
word. The reset labels are sampled at the first edge with ``rst_n`` low,
against the phase of the cycle before, in flops that start at 0 and are not
reset.

A label counts the hits of every instance, so the unit testbench of the run
controller adds to the controller's labels. ``make coverage`` fails while a
label is unhit, and also when the lines or branches of the logic BIST's
file list fall below 90 % after the exclusions of
``dv/cov/lbist_exclusions.txt``.

The following table gives each label, what hits it, and top-level tests
that between them hit every label of the row in the last ``make coverage``
run.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - What it hits
     - Tests
   * - cov_refuse_n_zero, cov_refuse_l_short, cov_refuse_l_long,
       cov_refuse_d_range, cov_refuse_s_zero, cov_refuse_p_range,
       cov_refuse_seed_zero
     - A START refused for causes 1 to 7 in turn, with no ``run_go`` and
       ``done`` high two cycles after the check
     - refuse_causes, refuse_short_load
   * - cov_refuse_combined
     - A refused START with two or more causes at once
     - refuse_causes
   * - cov_seed_zero_compress
     - SEED = 0 with the other settings in range, run in compression mode
     - refuse_causes
   * - cov_por_run
     - A ``por_start`` rise while idle, with no write at its edge, and its
       ``run_go``
     - golden_<row>, por_release, por_after_writes
   * - cov_por_collision, cov_por_collision_start
     - A write, and a START write, at the edge of an accepted ``por_start``
       rise, with ``pslverr``
     - por_collision
   * - cov_por_while_busy
     - A ``por_start`` rise while BUSY
     - busy_writes, por_collision
   * - cov_start_while_busy, cov_write_locked
     - START and a full-strobe settings write while BUSY, with ``pslverr``
     - busy_writes
   * - cov_selftest_pass, cov_selftest_fail, cov_compress_done
     - A self-test run ending without ABORT with a matching and with a
       differing MISR, and a compression run ending without ABORT
     - good_<row>, stuck_<row>, compress_prod
   * - cov_abort_entry, cov_abort_load, cov_abort_capture, cov_abort_exit
     - The first ABORT of a run before its first shift, in a load, in a
       capture sequence and in the exit
     - abort_entry, abort_load, abort_capture, abort_exit
   * - cov_abort_compress_load
     - The first ABORT of a compression run in a load
     - cover_compress_abort
   * - cov_overrun_entry, cov_overrun_capture, cov_overrun_last,
       cov_overrun_abort
     - A dropped word before load 1's window, in a capture sequence, in the
       exit, and after an ABORT
     - compress_overrun, cover_compress_abort
   * - cov_gap_init, cov_gap_last_word
     - A word gap among the initialization words, and one before the last
       shift word of a load
     - compress_gaps
   * - cov_shift_d1, cov_shift_d16
     - A self-test run at D = 1 and at D = 16 ending without ABORT
     - shift_delay
   * - cov_setup_s1, cov_setup_s15
     - A run at S = 1 and at S = 15 ending without ABORT
     - capture_setup
   * - cov_pulses_p1, cov_pulses_p2, cov_pulses_p3, cov_pulses_p4
     - A run at each P from 1 to 4 ending without ABORT
     - capture_pulses
   * - cov_init_zero, cov_init_max
     - A compression run at I = 0 and at I = 15 ending without ABORT
     - compress_init_zero, compress_init_max
   * - cov_reset_load, cov_reset_capture, cov_reset_compress_load
     - ``rst_n`` low in a load, in a capture sequence, and in a load of a
       compression run
     - reset_load, reset_capture, compress_reset_load

The test ``cover_compress_abort`` (row SMALL, listed in
``dv/lbist/tb/tests_cover.mk``) was written for these points. It drops a
word in the entry of a compression run, aborts in the middle of load 2 and
among its initialization words with words still arriving, and then runs an
encoded run after CLEAR.
