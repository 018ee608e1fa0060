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

stim.txt
--------

One command per line, ``<cycle> <command> <arguments>``, in cycle order. An
input set for cycle t is driven from the falling edge inside cycle t and
holds until changed.

======================================  ======================================
Command                                 Meaning
======================================  ======================================
``rst <level>``                         ``rst_n``
``por <level>``                         ``por_start``
``ch <valid> <word hex>``               ``ch_in_valid`` and ``ch_in``
``func <level>``                        the core's functional clock enable
``apbw <addr hex> <data hex> <strb>     APB write whose access edge is
<pslverr>``                             <cycle>; setup in cycle - 1
``apbr <addr hex> <data hex>            APB read, prdata and pslverr checked
<pslverr>``                             at the access edge <cycle>
``apbsave <addr hex> <slot>``           read and keep the value in a slot
``apbdiffer <addr hex> <slot>``         read and require a value different
                                        from the slot's
``fault <kind> <c> <i>``                kind sa0, sa1, str or stf
``xseed <seed>``                        reseed the X source generator
``xmode <rand|x>``                      X sources random or ``1'bx``
``flop <c> <i> <value>``                require core flop (c, i) to hold the
                                        value in cycle <cycle>
``end``                                 last cycle of the test
======================================  ======================================

expect.txt
----------

One line for cycle 1 and one for every cycle in which an output changes::

   <cycle> <test_mode> <scan_en> <core_clk_en> <done> <pass> <pready>
           <ch_out_valid> <ch_out hex> <ch_out_xmask hex> <chain_si hex>

The testbench compares the outputs of every cycle with the latest line at or
before it. A set bit of ``ch_out_xmask`` marks an output bit that the model
gives as unknown, which is compared only in four-state runs, where it must be
``x``.
