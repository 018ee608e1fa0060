.. ===========================================================================
.. lbist_interface.rst : Astoria-LBIST datasheet and specification
.. ===========================================================================

######################################
Astoria-LBIST interface specification
######################################

.. sectnum::

.. contents::
   :local:
   :depth: 1

Design
======

Astoria-LBIST is an at-speed logic BIST with scan compression for one core.
The core's scan flops are stitched into CH short chains. In self-test mode a
pseudo-random pattern generator (PRPG) fills the chains through a phase
shifter, the core captures at the functional clock rate, and the chain
outputs are compacted into a MISR whose final signature is compared on chip
with a golden signature. In compression mode the same 32-bit register works
as a continuous-flow decompressor for a tester's deterministic patterns,
which arrive on E channel inputs, and the compactor's K outputs drive the
tester channel outputs.

The block has one clock, ``clk`` (96 MHz), and one active-low reset,
``rst_n``, asserted asynchronously and released through a two-flop reset
synchronizer. There is no clock crossing. The block never drives a clock.
It drives one clock enable per cycle, ``core_clk_en``, into the on-chip
clock controller ``ast_lbist_occ``, which is placed at the core's clock root
and gates the core's clock.

The block is usable alone. Its top module is ``ast_lbist``, its file list is
``rtl/lbist/ast_lbist.f`` and its C register header is
``sw/ast_lbist_regs.h``.

Configuration
=============

The include file ``ast_lbist_cfg.vh`` holds the configuration rows, and the
top-level parameter ``CONFIG`` selects one. The file is written by
``scripts/gen_lbist_cfg.py``, which also checks every table (section
`Constant tables`_). A row gives the following values.

==========  ==============  ================================================
Value       Range           Meaning
==========  ==============  ================================================
CH          8 to 128        scan chains, at most 2^(K-1)
E           1 to 8          tester channel inputs
K           2 to 8          compactor outputs and tester channel outputs
LCHAIN      1 to LMAX       flops in the longest chain
LMAX        16 to 4,096     longest load that the shift counter allows
==========  ==============  ================================================

A row also gives the reset value of every setting (section `Registers`_)
and its constant tables. A row with a value out of range, or with a reset
setting that the settings check would refuse, stops elaboration by
instantiating the missing module ``ast_lbist_config_row_breaks_a_limit``.

The rows are these.

======  ========  ===  ==  ==  ======  =====  ========================================
CONFIG  Name      CH   E   K   LCHAIN  LMAX   Use
======  ========  ===  ==  ==  ======  =====  ========================================
0       PROD      64   4   8   512     512    radar transceiver digital core
1       MINIMAL   8    1   4   16      16     smallest row
2       ONEFLOP   8    2   4   1       16     every chain one flop long
3       LARGE     128  8   8   64      4,096  largest row
4       SMALL     16   2   5   24      64     main test row
5       E1        16   1   6   32      64     one tester channel
6       E8        32   8   8   32      128    eight tester channels
7       OVERSIZE  16   2   4   16      16     CH above 2^(K-1), refused
======  ========  ===  ==  ==  ======  =====  ========================================

The reset settings of the rows are these.

========  ==========  =====  =====  ==  ==  ==  ==
Row       SEED        N      L      D   I   S   P
========  ==========  =====  =====  ==  ==  ==  ==
PROD      6A09E667    2,048  512    1   15  4   2
MINIMAL   00000001    8      16     1   15  1   1
ONEFLOP   BB67AE85    16     1      1   4   2   2
LARGE     3C6EF372    4      64     1   8   4   2
SMALL     A54FF53A    32     24     1   8   2   2
E1        510E527F    16     32     2   15  3   1
E8        9B05688C    16     32     1   8   1   3
========  ==========  =====  =====  ==  ==  ==  ==

CHAIN_MASK resets to 0 in every row. The GOLDEN reset value of PROD is a
placeholder of 0. The integrator replaces it with the signature found by
simulating the power-on run on the core's netlist (section `Integration
rules`_). The GOLDEN reset value of each test row is the reference model's
signature of the row's reset run on the testbench core of that row.

Pins
====

The top-level ports are these. Every output is driven by a register, except
``prdata``, ``pslverr`` and ``pready``.

===============  ===  =======  ==============================================
Port             Dir  Width    Meaning
===============  ===  =======  ==============================================
clk              in   1        clock, 96 MHz
rst_n            in   1        asynchronous reset, active low
psel             in   1        APB4 select
penable          in   1        APB4 enable
pwrite           in   1        APB4 write
paddr            in   8        APB4 byte address
pwdata           in   32       APB4 write data
pstrb            in   4        APB4 write strobes
pprot            in   3        APB4 protection, ignored
prdata           out  32       APB4 read data
pready           out  1        APB4 ready, low while the block is in reset
pslverr          out  1        APB4 error
por_start        in   1        power-on test request, a level
done             out  1        run ended
pass             out  1        self-test run ended with a matching signature
test_mode        out  1        core in test mode
scan_en          out  1        core scan enable
core_clk_en      out  1        core clock enable, to ``ast_lbist_occ``
chain_si         out  CH       chain scan inputs
chain_so         in   CH       chain scan outputs
ch_in_valid      in   1        tester channel word valid
ch_in            in   E        tester channel word
ch_out_valid     out  1        compactor output valid
ch_out           out  K        compactor output
===============  ===  =======  ==============================================

Timing conventions
==================

Edges are rising edges of ``clk``. A register written at edge t shows its
new value from edge t. Cycle t is the clock period that ends at edge t, so
an input sampled at edge t is the value driven in cycle t, and an output
set at edge t is seen in cycle t + 1.

A clock enable set at edge e gives the core one clock pulse at edge e + 1,
because the clock gate latches the enable while ``clk`` is low. Edge e is
the enable edge and e + 1 the pulse edge. A pulse with ``scan_en`` high is
a shift, and a pulse with ``scan_en`` low is a capture.

Chains
======

Chain c has l_c flops, 1 <= l_c <= LCHAIN. Flop 0 takes ``chain_si[c]`` and
flop l_c - 1 drives ``chain_so[c]``. At a shift every flop takes its
neighbour's value and flop 0 takes ``chain_si[c]``. After L shifts a chain
of l_c flops holds the last l_c bits of the load, flop i the bit of shift
L - 1 - i. The first L - l_c bits of the load pass through and leave in the
same load, after the chain's l_c response bits.

The bit that leaves chain c at a shift is the value of ``chain_so[c]`` in the
cycle before the pulse edge. The block samples it at the pulse edge.

Data path
=========

Ring generator
--------------

The PRPG and decompressor is a 32-bit ring generator in internal-XOR form
with a primitive characteristic polynomial ``x^32 + sum(RING_POLY[i] x^i)``.
RING_POLY is a row constant and bit 0 of it is set. One step of state s,
with injected word w in compression mode, gives s' as follows.

* ``s'[0] = s[31]``
* ``s'[i] = s[i-1] ^ (RING_POLY[i] & s[31])`` for i from 1 to 31
* then, in compression mode only, ``s'[INJ[e]] ^= w[e]`` for e from 0 to
  E - 1

The injection taps INJ are ``floor(e * 32 / E)``. A step happens at every
shift in self-test mode and at every accepted channel word in compression
mode, and at no other edge.

Phase shifter and chain input register
--------------------------------------

Chain c's input is the XOR of the three stages ``PS[c][0..2]`` of the new
state s'. At a shift step the chain input register loads it, so
``chain_si[c]`` holds the XOR of the taps of the state after the step. The
chain input register loads at shift steps only, holds otherwise (also
between runs), and resets to 0.

Chain mask and compactor
------------------------

Chain output bit c is forced to 0 when ``CHAIN_MASK`` bit c is set. Chain c
has a compactor column ``COLS[c]``, a K-bit vector of odd weight distinct
from every other chain's. Compactor output k is the XOR of the masked
outputs of the chains whose column has bit k set.

The unload pipeline has three registers. At the pulse edge of a shift (e +
1) the chain output register samples ``chain_so``. At e + 2, if the shift
unloads a load other than load 1, the compactor output register loads the
compacted value and ``ch_out_valid`` rises for one cycle. Otherwise the
output register holds and ``ch_out_valid`` is low. At e + 3 the MISR takes
the compactor output register (self-test mode only). ``ch_out`` is the
compactor output register in both modes, and resets to 0.

MISR
----

The MISR is 32 bits in internal-XOR form with the primitive polynomial
MISR_POLY, stepped as the ring generator without injection. Compactor output
k enters at the stage set ``MISR_IN[k]``. An update with compactor output y
is ``m' = step(m) ^ XOR(MISR_IN[k] for every k with y[k] = 1)``. The MISR
updates at every edge at which the compactor output register holds valid
data of a self-test run, and holds otherwise.

Constant tables
---------------

Each row's RING_POLY, INJ, PS, COLS, MISR_POLY and MISR_IN stand in the
include file. The script that writes them checks the following, and
``make test`` runs it again on the committed file.

* Both polynomials are primitive.
* Every compactor column is distinct and of odd weight, and CH is at most
  2^(K-1).
* For every two chains, the ring sequences seen through their phase shifter
  taps are at least LMAX shifts apart (channel separation).
* Within any four consecutive shifts of a load, no chain input cell is
  constant, no two are equal and no three add to 0, as linear functions
  over GF(2). In self-test mode the functions are taken over the ring state.
  In compression mode they are taken over the load's channel bits, from the
  zero state through the row's reset I initialization words, for every
  window up to the first one whose preceding state has full rank. Every
  later window has the same functions over that state and its own words.
  A test cube with up to three care bits in such a window therefore always
  encodes at the reset I.
* For every two chains c and c' and every distance d from 0 to LMAX, the
  MISR stepped d times from c's input vector differs from c''s input vector,
  so errors in two chains up to LMAX shifts apart never cancel.
* On the production row, the reset I is at least ceil(32 / E) plus the
  ring's spreading depth. The spreading depth is the largest number of
  steps that a bit injected at the nearest tap below a stage needs to reach
  that stage (7 for E = 4).

Columns are assigned in order of weight, the K columns of weight 1 first.
With one error in each of any odd number of chains, or one or two failing
chains, in one shift, the compactor output changes. The aliasing of the
MISR is 2^-32 for random errors only.

Registers
=========

The registers are 32 bits wide at word-aligned byte addresses. A read of
CTRL returns 0.

========  ===========  ====  ================================================
Address   Name         Type  Contents
========  ===========  ====  ================================================
0x00      CTRL         W     commands
0x04      STATUS       R     run status and sticky flags
0x08      SEED         RW    PRPG seed [31:0]
0x0C      PATTERNS     RW    N [23:0]
0x10      SHIFT        RW    L [12:0], D [20:16], I [27:24]
0x14      CAPTURE      RW    S [3:0], P [10:8]
0x18      GOLDEN       RW    golden signature [31:0]
0x1C      MISR         R     MISR state
0x20      PRPG         R     ring generator state
0x24      PATTERN      R     load in progress [24:0]
0x28      CONFIG       R     CH [7:0], E [11:8], K [15:12], LMAX [28:16]
0x2C      CHAINS       R     LCHAIN [12:0], mask words [18:16]
0x40+4i   CHAIN_MASK   RW    mask of chains 32i to 32i + 31
========  ===========  ====  ================================================

CHAIN_MASK has ceil(CH / 32) words. Bits of chains at or above CH read 0
and ignore writes. Bits of the settings registers outside their fields read
0 and ignore writes. Settings reset to the row's values.

The CTRL bits are these.

===  ======  ==================================================================
Bit  Name    Action when written as 1
===  ======  ==================================================================
0    START   start a run, when no run is busy
1    MODE    with START: 0 self-test, 1 compression
2    ABORT   end the busy run early
3    CLEAR   clear the sticky flags
===  ======  ==================================================================

The STATUS bits are these.

=======  =============  ====================================================
Bit      Name           Meaning
=======  =============  ====================================================
0        BUSY           a run was started and has not ended
1        DONE           the last run ended (also the ``done`` pin)
2        PASS           the last run was a self-test run, not aborted, whose
                        signature matched (also the ``pass`` pin)
3        FAIL           the last run was a self-test run, not aborted, whose
                        signature did not match
4        ABORTED        the last run was ended by ABORT
5        REFUSED        the last START was refused by the settings check
6        MODE           mode of the current or last run
7        POR_RUN        the current or last run was started by por_start
11:8     CAUSE          refusal cause, 0 when not refused
16       START_IGNORED  sticky: a START or a por_start rise came while busy
17       WRITE_LOCKED   sticky: a settings write came while busy
18       COLLISION      sticky: a write met an accepted por_start rise
19       OVERRUN        sticky: a channel word was dropped in a run
=======  =============  ====================================================

At the edge at which a START or por_start is accepted, BUSY is set, MODE and
POR_RUN take the new run's values, and DONE, PASS, FAIL, ABORTED, REFUSED
and CAUSE clear. The sticky flags are cleared only by CLEAR and by reset. A
flag set at the edge of a CLEAR stays set.

APB access
==========

The slave has no wait states. ``pready`` is high whenever the block is out of
reset. An access completes at its access edge (``psel`` and ``penable``
high and ``pready`` high). A read returns the register value held in the
access cycle. ``prdata`` and ``pslverr`` are meaningful in the access cycle
only, and ``prdata`` is 0 otherwise.

An access gets ``pslverr`` and changes nothing in the following cases.

* The address is not in the map, or a write is to a read-only register.
* A write has ``pstrb`` other than 4'b1111.
* A write to a setting (SEED, PATTERNS, SHIFT, CAPTURE, GOLDEN,
  CHAIN_MASK) while BUSY is set. WRITE_LOCKED is set.
* Any write whose access edge is the edge at which a por_start rise is
  accepted. COLLISION is set.

A CTRL write with START while BUSY is set gets ``pslverr`` and sets
START_IGNORED, and its ABORT and CLEAR bits still act. A CTRL write with
START while idle starts a run and its ABORT bit is ignored. Reads and ABORT
are always accepted. A write is never refused for a value out of range; the
settings check decides at START.

Runs
====

Starting
--------

A run starts at edge a, the access edge of a CTRL write with START while
BUSY is clear, or the edge at which a por_start rise is accepted (section
`Power-on start`_). The settings check runs in the cycle after a, on the
settings held then, so a settings write whose access edge is a - 1 or
earlier is used. Settings cannot change from a on, because BUSY is set.

The check refuses a run for the first of these causes.

=====  ======================================================================
Cause  Setting
=====  ======================================================================
1      N = 0
2      L below LCHAIN
3      L above LMAX
4      D = 0 or D above 16
5      S = 0
6      P = 0 or P above 4
7      SEED = 0 in self-test mode
=====  ======================================================================

A refused run ends at edge a + 2: DONE and REFUSED are set with the cause,
PASS stays low and BUSY clears. Nothing else changes.

Self-test run
-------------

A run of N patterns has N + 1 loads of L shifts each. Load 1 fills pattern
1, load n + 1 unloads pattern n's response while it fills pattern n + 1,
and load N + 1 only unloads. A capture sequence follows each of loads 1 to
N. The unload of load 1 is the core's power-up content and never reaches
the MISR or ``ch_out_valid``.

The run's edges, relative to a, are these. g_k is the enable edge of load
k's last shift.

===================================  ========================================
Edge                                 Event
===================================  ========================================
a + 2                                ``test_mode`` rises, MISR cleared, PRPG
                                     loaded with SEED, PATTERN set to 1
a + 2 + S                            ``scan_en`` rises
a + 1 + 2S                           enable edge of load 1's first shift
g_k - (L - 1) D + j D                enable edge of shift j of load k,
                                     j = 0 to L - 1
g_k + 1 + S                          ``scan_en`` falls
g_k + 2S + i                         enable edge of capture pulse i,
                                     i = 0 to P - 1 (k <= N)
g_k + 3S + P                         ``scan_en`` rises, PATTERN increments
                                     (k <= N)
g_k + 4S + P - 1                     enable edge of load k + 1's first shift
g_(N+1) + 1 + 2S                     ``test_mode`` falls
g_(N+1) + 2 + 2S                     ``done`` rises with ``pass``
===================================  ========================================

So no other cycle lies inside a load, and ``scan_en`` changes at least S
edges away from every pulse edge. The PRPG steps once at every shift enable
edge and at no other edge. At the done edge PASS is set if the MISR equals
GOLDEN, and FAIL otherwise.

The run length, from a to the edge at which ``done`` rises, is exactly

   (N + 1) (L - 1) D + N (4S + P - 1) + 4S + 3

cycles. The MISR holds its final value from g_(N+1) + 3 on, before the
compare.

Compression run
---------------

A compression run has the loads and capture sequences of a self-test run,
with its shifts paced by the tester's channel words instead of D. The
channel input register samples ``ch_in_valid`` and ``ch_in`` at every edge.
A word sampled at edge w has decision edge w + 1.

A load window opens at the decision edge at which a self-test run would
enable the load's first shift: a + 1 + 2S for load 1 and g_k + 4S + P - 1
for load k + 1. In an open window the first I accepted words are
initialization words and the next L are shift words. An accepted word steps
the ring generator at its decision edge with the word injected. A shift
word also loads the chain input register and enables a shift at its
decision edge, so the shift's chain bits come from the state after its own
injection. The window closes at the decision edge of its L-th shift word,
which is g_k, and the capture sequence and the end of the run follow g_k as
in a self-test run. There is no bubble when words come every cycle. Gaps
are allowed anywhere.

The ring generator is cleared to 0 at edge a + 2 and at edge g_k + 1 of
every load, so every load starts from the zero state.

A word is in the run if its decision edge lies from a + 3 to the done edge.
A word in the run whose decision edge is outside an open window (during the
entry, a capture sequence, after load N + 1 or after ABORT) is dropped and
sets OVERRUN, and the run goes on. A word outside a run is ignored. In a
self-test run the channel inputs are ignored.

The compactor outputs of the unload shift of a shift word sampled at edge w
are on ``ch_out`` with ``ch_out_valid`` in cycle w + 4. The MISR holds its
cleared value. At the done edge PASS and FAIL stay low.

A tester streaming without gaps sends load 1's first word in cycle a + 2S
and load k + 1's first word 4S + P - 1 cycles after load k's last shift
word.

Abort
-----

ABORT takes effect at edge b, the access edge of its CTRL write, if BUSY is
set and b is not the done edge. ABORTED is set at b.

* No shift is enabled, and no channel word is accepted, at a decision or
  enable edge after b.
* If the last shift of load k <= N was enabled at or before b, the capture
  sequence of load k is completed as scheduled.
* The exit then starts at edge x = max(b + 1, lp + S), where lp is the pulse
  edge of the last pulse of the run. A run without a pulse takes lp = b + 1,
  so x = b + 1 + S. ``scan_en`` makes no scheduled rise after b, is low from
  x, ``test_mode`` falls at x + S, and ``done`` rises at x + S + 1 with PASS
  and FAIL low. PATTERN does not increment after b.
* An ABORT that comes when load N + 1's last shift is already enabled, or
  after an earlier ABORT, sets ABORTED and changes no timing.
* An ABORT at a + 1, which only a write in the cycle after a por_start
  rise can give, acts on the run from a + 2 as above. On a refused run it
  sets ABORTED beside REFUSED and changes no timing.

Power-on start
--------------

``por_start`` is a level from the chip's reset sequencer. It passes a
two-flop synchronizer, and an edge register that resets to 0 detects its
rise, so a ``por_start`` that is high when ``rst_n`` is released starts one
run per reset. If the synchronizer's first flop first samples it high at
edge q, the rise is seen at edge a = q + 2.

A rise at a while BUSY is clear starts a self-test run. At a the settings
registers load the row's reset values, so reads show what runs. A write
whose access edge is a gets ``pslverr``, is ignored and sets COLLISION. A
rise while BUSY is set is ignored and sets START_IGNORED.

Reset
-----

``rst_n`` low clears every register of the block at once, in every phase:
``test_mode``, ``scan_en``, ``core_clk_en``, ``done``, ``pass``,
``ch_out_valid``, ``ch_out`` and ``chain_si`` fall, the run is dropped, the
settings take the row's values and the sticky flags clear. ``pready`` is
low, so no APB transfer completes, and channel words are ignored. If r is
the first edge at which ``rst_n`` is high, the block leaves reset at r + 1
and the first access edge is r + 2. A ``por_start`` high through the
release is first sampled at q = r + 2 and starts a run at r + 4.

Clock controller
================

``ast_lbist_occ`` is a separate module, placed at the core's clock root.

============  ===  ===================================================
Port          Dir  Meaning
============  ===  ===================================================
clk           in   clock
test_mode     in   ``test_mode`` of the block
test_clk_en   in   ``core_clk_en`` of the block
func_clk_en   in   the core's functional clock enable
core_clk      out  gated core clock
============  ===  ===================================================

The enable is ``test_clk_en`` when ``test_mode`` is high and ``func_clk_en``
otherwise. It passes the clock gate wrapper ``ast_lbist_clock_gate``, a
latch-based gate whose latch is open while ``clk`` is low. The wrapper holds
a simulation model, and with ``AST_LBIST_KIT_CLOCK_GATE`` defined it
instantiates the kit's gate cell (sg13g2_lgcp_1).

Integration rules
=================

* Place ``ast_lbist_occ`` at the core's clock root and balance the core's
  clock tree from its output. The block's pins to the core come from
  registers clocked by ``clk``.
* ``scan_en`` and ``test_mode`` must settle at every core flop within S
  cycles. Choose S from the routed net's delay.
* Mask every chain that can carry an unknown value after the last capture
  pulse, or force the X source to a constant while ``test_mode`` is high.
  With P of 2 or more an X captured at one pulse spreads through the
  capture logic at the next, so the list comes from the reference model,
  which carries X through all P pulses.
* Reset the core after a run before functional use. A run leaves the core
  in test content.
* Set the production GOLDEN reset value to the signature of the power-on
  run, found by simulating that run on the core's netlist with the
  reference model's settings.
* Raise ``por_start`` only for the resets that must test. Every reset
  release with ``por_start`` high runs the test again.
* Hold the core's functional clock enable low while ``test_mode`` is high.

Unit interfaces
===============

The units and their connections are fixed here, so that each can be built
and checked alone. All units take ``clk`` and the synchronized reset
``rst_n``. A control input named for an action (load, step, clear, sample)
acts at the edge that ends the cycle in which it is high.

``ast_lbist`` instantiates ``ast_reset_sync``, ``ast_sync`` for
``por_start``, and the units below. ``pready`` is the synchronized reset.

ast_lbist_regs
--------------

Parameters: CH, E, K, LCHAIN, LMAX and the row's reset settings (RST_SEED,
RST_N, RST_L, RST_D, RST_I, RST_S, RST_P, RST_GOLDEN, RST_MASK).

=============  ===  ======  ====================================================
Port           Dir  Width   Meaning
=============  ===  ======  ====================================================
APB            in   .       psel, penable, pwrite, paddr, pwdata, pstrb, pprot
prdata         out  32      read data
pslverr        out  1       error
por_sync       in   1       synchronized ``por_start`` level
set_seed       out  32      SEED
set_n          out  24      N
set_l          out  13      L
set_d          out  5       D
set_i          out  4       I
set_s          out  4       S
set_p          out  3       P
set_golden     out  32      GOLDEN
set_mask       out  CH      CHAIN_MASK
run_mode       out  1       mode of the current or last run (1 compression)
run_go         out  1       high in cycle a + 2 of a run that passed the check
abort_req      out  1       high in cycle b + 1 of an accepted ABORT
run_end        in   1       from ctrl, high in the cycle that ends at the done
                            edge
overrun        in   1       from ctrl, sets OVERRUN at the end of its cycle
pattern        in   25      from ctrl, PATTERN read-back
prpg_state     in   32      PRPG read-back
misr_state     in   32      MISR read-back
misr_match     in   1       MISR equals GOLDEN
done           out  1       DONE
pass           out  1       PASS
=============  ===  ======  ====================================================

ast_lbist_ctrl
--------------

Parameters: none besides the widths of the defines include.

=============  ===  ======  ====================================================
Port           Dir  Width   Meaning
=============  ===  ======  ====================================================
run_go         in   1       start the run at the end of this cycle (edge a + 2)
run_mode       in   1       1 compression
abort_req      in   1       ABORT accepted at the edge that began this cycle
set_n ... p    in   .       N, L, D, I, S, P, held for the whole run
ch_word_valid  in   1       channel input register valid (decision cycle)
test_mode      out  1       pin
scan_en        out  1       pin
core_clk_en    out  1       pin
prpg_seed      out  1       load SEED into the ring generator
prpg_clear     out  1       clear the ring generator
prpg_step      out  1       step the ring generator (with injection in
                            compression mode)
chain_load     out  1       load the chain input register (a shift step)
unload_sample  out  1       chain output register samples at the pulse edge;
                            high in the cycle after a shift's enable edge
unload_valid   out  1       with unload_sample: the shift unloads load 2 or later
misr_clear     out  1       clear the MISR
run_end        out  1       high in the cycle that ends at the done edge
overrun        out  1       a word in the run was dropped
pattern        out  25      PATTERN
=============  ===  ======  ====================================================

ast_lbist_prpg
--------------

Parameters: E, RING_POLY, INJ. It holds the channel input register and the
ring generator state.

=============  ===  ======  ====================================================
Port           Dir  Width   Meaning
=============  ===  ======  ====================================================
ch_in_valid    in   1       pin
ch_in          in   E       pin
seed           in   32      SEED
seed_load      in   1       load the seed
clear          in   1       clear to 0
step           in   1       step
inject         in   1       with step: inject the channel input register's word
ch_word_valid  out  1       channel input register valid
state          out  32      ring generator state
state_next     out  32      the state after a step in this cycle, for the phase
                            shifter
=============  ===  ======  ====================================================

ast_lbist_phase_shift
---------------------

Parameters: CH, PS. Ports: ``state_next`` (in, 32), ``load`` (in) and
``chain_si`` (out, CH, the chain input register).

ast_lbist_compactor
-------------------

Parameters: CH, K, COLS. Ports: ``chain_so`` (in, CH), ``sample`` and
``sample_valid`` (in, from unload_sample and unload_valid), ``mask`` (in,
CH), ``ch_out`` (out, K) and ``ch_out_valid`` (out). It holds the chain
output register and the compactor output register.

ast_lbist_misr
--------------

Parameters: K, MISR_POLY, MISR_IN. Ports: ``clear`` (in), ``enable`` (in,
high during a self-test run), ``in_valid`` and ``in_data`` (in, K, from the
compactor's output register), ``golden`` (in, 32), ``state`` (out, 32) and
``match`` (out, state equals golden).

Budgets
=======

The following budgets hold at every row.

==============  ===========================================================
Budget          Figure
==============  ===========================================================
Clock           96 MHz at the slow corner in synthesis
Shift rate      one shift every D cycles in self-test mode, one per shift
                word in compression mode, no other cycle inside a load
Capture         P pulses in consecutive cycles, ``scan_en`` stable S cycles
                either side of every pulse
Run length      the formula of section `Self-test run`_
Compaction      one or two failing chains in one shift always seen; two
                failing chains up to LMAX shifts apart never cancel in the
                MISR
Encoding        at least 99 % of random cubes with care bits on 1 % of the
                chain bits encode on the production row at its reset I
==============  ===========================================================
