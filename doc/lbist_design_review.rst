.. ===========================================================================
.. lbist_design_review.rst : logic BIST review findings and their tests
.. ===========================================================================

#############################
Astoria-LBIST design review
#############################

.. sectnum::

Findings
========

The logic BIST plan was reviewed before design work by reviewers who had no
part in it, working concrete cases through it. Every finding was fixed in
the plan and in the Astoria-LBIST interface specification, and each row
names the tests or runs that would fail if the fault came back. Test names
are those printed by ``make test``. Each top-level test runs in the
simulator (``lbist.top.NAME``) and, unless it needs four-state values,
under Verilator (``lbist.vtop.NAME``).

The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LR1
     - P = 2. An X source on a flop of masked chain A is captured at pulse
       1 and reaches flop g of unmasked chain B at pulse 2 (a memory's read
       register feeding the next stage). The signature changes with every X
       draw, so a good part passes at random. Masking contained X only for
       P = 1.
     - high
     - The reference model carries X through all P pulses and lists every
       chain that can hold an X after the last pulse. The datasheet's
       integration rules ask for those chains to be masked or the X source
       forced constant in test mode.
     - ``x_masked``, ``x_spread_masked`` (masked as the model lists, the
       model's signature for two X draws), ``x_spread_unmasked`` (the MISR
       differs between two draws), ``x_fourstate_masked``,
       ``x_fourstate_unmasked``, ``compress_x_fourstate``
   * - LR2
     - por_start held high through the reset release never ran the test
       with an edge register reset to 1, so done never rose. por_start after
       software left N = 1 with its own golden reported pass for a
       one-pattern test. A por_start edge meeting an APB START had no stated
       outcome.
     - high
     - por_start is a synchronized level whose edge register resets to 0,
       so one run starts per reset when it is high at release. A por_start
       run is a self-test run with the row's values, loaded into the
       registers. por_start wins a same-cycle collision and the write gets
       PSLVERR and sets COLLISION. The warm-reset integration rule.
     - ``por_release``, ``por_after_writes``, ``por_collision``, the
       ``golden_*`` tests (each row's power-on run passes with its GOLDEN)
   * - LR3
     - L = 1 on a core with 16- and 12-flop chains. Flops 2 to 16 keep
       power-up content, the capture spreads it and load 2 unloads it, so
       the signature depends on the initial state and a good part fails.
       Only L above LMAX was refused.
     - medium
     - The row gives LCHAIN, the longest chain, and a START with L below it
       is refused (cause 2). L = 1 runs on the row whose chains are all one
       flop long.
     - ``refuse_short_load``, ``refuse_causes``, ``load_oneflop``,
       ``load_lchain`` (unequal chains from a random initial state)
   * - LR4
     - K = 8 outputs entering MISR stages 0 to 7. A fault seen in flop j of
       chain A (column {0}) and flop j - 1 of chain B (column {1}) gives
       errors at unload shifts t and t + 1. The MISR moves the first onto
       stage 1, where the second cancels it, so the fault escapes with
       certainty instead of 2^-32.
     - medium
     - Each compactor output enters the MISR at a set of stages chosen by
       the table script, so that the MISR stepped d times from one chain's
       input vector never equals another chain's for d from 0 to LMAX. The
       check runs beside the primitivity check, and 2^-32 is stated for
       random errors only.
     - ``lbist.model.tables`` (the script's check of the committed tables),
       ``two_chain_errors``
   * - LR5
     - Production row in compression mode with I = 0. After the per-load
       reset the first shifts see a state holding at most four injected
       bits, so about two thirds of the chain inputs are constant 0 and
       only about 60 % of cubes with 1 % care bits encode, against the 99 %
       target. Whether a shift used the state before or after its own word
       was open.
     - medium
     - A shift word's chain bits come from the state after its own
       injection. The target is stated at the row's reset I (15), which is
       at least ceil(32 / E) plus the ring's spreading depth. The figure at
       I = 0 is reported as measured, not as a target.
     - ``make lbist-encoding`` (both figures), ``compress_prod``,
       ``compress_e1``, ``compress_e8``, ``compress_init_zero``,
       ``compress_init_max`` (every care bit checked at capture)
