.. ===========================================================================
.. psn_test_plan.rst : scan network features, cover points and tests
.. ===========================================================================

########################
Astoria-PSN test plan
########################

.. sectnum::

.. contents::
   :local:
   :depth: 1

Verification
============

The scan network is verified against its reference model
(``dv/psn/model/psnmodel``), which is written from the Astoria-PSN interface
specification. Every top-level test is a scenario from which the model writes
the stimulus and the expected egress words with their cycles, the register
values read back, the scan and capture events, the core states, the repair
pins and the fuse image. The testbench ``tb_psn`` compares all of them cycle
by cycle on the configuration row the test names. Two unit testbenches
exercise the node's field logic and register framing (``unit.node``) and the
scan host (``unit.scan_host``), and the system testbench runs the memory
BIST's fail events into the repair hosts (``sys.*``). The assertions of the
bound checkers in ``dv/psn/sva`` run in every test.

Test names are those printed by ``make test``. Each top-level test runs in the
simulator (``psn.top.NAME``) and under Verilator (``psn.vtop.NAME``), and the
unit and system tests likewise (``psn.unit``, ``psn.vunit``, ``psn.sys`` and
``psn.vsys``). The tables below give the simulator's names.

The features that a test must reach are written as cover properties. Each is
labelled ``cov_<name>`` and sits in a cover module of ``dv/psn/cov`` that is
bound to the RTL module holding its signals (``ast_psn_ingress``,
``ast_psn_root_regs``, ``ast_psn_node``, ``ast_psn_scan_host``,
``ast_psn_repair_host`` and ``ast_psn_fuse``). Nodes of one kind share their
cover module, and the rows differ in their nodes, so a label is met when at
least one of its points was hit in some bound instance over the whole run. A
point in a generate scope of a cover module counts on its own, so a label
that sits in several scopes needs a hit in each.

Features and tests
==================

The following table lists the features of the specification and the tests
that check them against the model.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Feature
     - Test
   * - Register reads and writes of every node on every row, broadcasts to
       each kind's range, packets without payload, and gaps anywhere
     - psn.top.regs_small8, psn.top.regs_small16, psn.top.regs_small32,
       psn.top.regs_prod, psn.top.regs_system, psn.top.regs_chain3,
       psn.top.regs_gaps, psn.top.regs_scanonly
   * - Scan patterns in unload and compare mode, with gaps, restarts, a
       disabled host, BUSY and the production row
     - psn.top.scan_unload, psn.top.scan_compare_good,
       psn.top.scan_compare_faulty, psn.top.scan_gaps, psn.top.scan_restart,
       psn.top.scan_disabled_host, psn.top.scan_busy, psn.top.scan_prod,
       psn.top.scan_faulty_scanonly
   * - Field placement across words and at the top of a 64-word frame, in
       both modes and at W = 8, 16 and 32
     - psn.top.cover_fields_w8, psn.top.cover_fields_w16,
       psn.top.cover_fields_w32, psn.top.scan_high_offset, psn.unit.node
   * - Capture sequence timing, CAPTURE_ERR, SH_CAPTURE writes inside a
       sequence, and a disable that ends one
     - psn.top.pr3_capture_too_short, psn.top.pr3_capture_long_enough,
       psn.top.scan_disable_ends_sequence, psn.top.cap_mid_s_up_w8 and the
       other ``cap_mid`` tests, psn.unit.scan_host
   * - Frame format limits and FRAME writes taken at the next SCAN header
     - psn.top.cover_c16_compare, psn.top.scan_format_lowered,
       psn.top.scan_reset_format, psn.top.pr1_frame_scan_b2b,
       psn.top.pr1_frame_scan_gap
   * - Errors of section Errors and the SYNC search that follows a CRC error
     - psn.top.err_crc_resync, psn.top.err_opcode, psn.top.err_bcast_read,
       psn.top.err_absent, psn.top.err_length, psn.top.err_write_ro,
       psn.top.err_field, psn.top.err_format, psn.top.err_sh_cmd,
       psn.top.random_mix_small8
   * - Reset in a packet, in a scan pattern and at the release edge, and a
       stream that starts during a fuse load
     - psn.top.reset_mid_packet, psn.top.reset_first_words,
       psn.top.reset_mid_scan, psn.top.reset_release_quiet,
       psn.top.reset_release_drop, psn.top.pr4_stream_in_load
   * - Root register accesses in stream order, with and without gaps
     - psn.top.pr1_status_clear_b2b, psn.top.pr1_status_clear_gap,
       psn.top.pr1_status_clear_b2b_w32
   * - Repair analysis, TRANSFER and the repair pins, from directed and
       random fail maps and from the memory BIST
     - psn.top.rep_flow_small8, psn.top.rep_random_maps,
       psn.top.rep_second_insertion, psn.top.rep_full_rate,
       psn.top.rep_cmd_meets_event, psn.top.rep_unrepairable,
       psn.sys.sys_rows, psn.sys.sys_cols, psn.sys.sys_mixed,
       psn.sys.sys_random
   * - Repair host command refusals
     - psn.top.cover_rh_refusals, psn.top.rep_refused_busy
   * - Fuse load, skipped slots, PROGRAM, FULL, VERIFY_FAIL, RELOAD and
       resets in a load and in a pulse
     - psn.top.rep_fuse_full, psn.top.rep_verify_fail_data,
       psn.top.rep_verify_fail_valid, psn.top.rep_reset_mid_load,
       psn.top.rep_reset_mid_program, psn.top.rep_reload_appended,
       psn.top.cover_fuse_skips_full, psn.top.cover_fuse_skips_full_prod,
       psn.top.fuse_blank_readback_small8
   * - Load time bounds and the held LO halves
     - psn.top.rep_load_bound_small8, psn.top.rep_load_bound_prod,
       psn.top.rep_held_halves_small8, psn.top.rep_held_halves_prod
   * - Random packet mixes of every kind, with scan patterns among them
     - psn.top.random_mix_small8, psn.top.random_mix_small16,
       psn.top.random_mix_small32, psn.top.random_mix_prod
   * - The layout row, also run on the routed netlist
     - psn.top.gate_layout

Cover points
============

The following table lists each feature, its cover points and tests that
between them hit every label of the row. The tests were taken from the
coverage data that ``make coverage`` writes for each run.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Feature
     - Cover point
     - Test
   * - Packets REG_WRITE, REG_READ and SCAN, and a SYNC header both ending
       the search and decoded as a packet
     - cov_packet_write, cov_packet_read, cov_packet_scan,
       cov_packet_sync_search, cov_packet_sync
     - psn.top.random_mix_prod
   * - CRC_ERR, OPCODE_ERR, BCAST_READ_ERR, LENGTH_ERR, ABSENT_ERR and
       DROP_ERR
     - cov_err_crc, cov_err_opcode, cov_err_bcast_read, cov_err_length,
       cov_err_absent, cov_err_drop
     - psn.top.random_mix_prod, psn.top.reset_first_words
   * - FORMAT_ERR and WRITE_ERR of the root, and a FRAME write taken
     - cov_err_format, cov_err_write, cov_frame_write
     - psn.top.err_format, psn.top.err_write_ro
   * - A gap inside a header, inside a register value and inside a frame
     - cov_gap_header, cov_gap_register, cov_gap_frame
     - psn.top.random_mix_prod
   * - Frames of P = 1 and P = 64 words
     - cov_frame_p1, cov_frame_p64
     - psn.top.scan_busy, psn.top.scan_high_offset
   * - A pattern that ends after C = 2 and after C = 16 capture frames
     - cov_pattern_c2, cov_pattern_c16
     - psn.top.cover_c16_compare, psn.top.cover_fields_w8
   * - At W = 8, a field that straddles two words and one that ends on a
       word's last bit, each in unload and compare mode
     - cov_field_straddle_unload_w8, cov_field_straddle_compare_w8,
       cov_field_word_end_unload_w8, cov_field_word_end_compare_w8
     - psn.top.cover_fields_w8
   * - The same at W = 16
     - cov_field_straddle_unload_w16, cov_field_straddle_compare_w16,
       cov_field_word_end_unload_w16, cov_field_word_end_compare_w16
     - psn.top.cover_fields_w16
   * - The same at W = 32
     - cov_field_straddle_unload_w32, cov_field_straddle_compare_w32,
       cov_field_word_end_unload_w32, cov_field_word_end_compare_w32
     - psn.top.cover_fields_w32
   * - Scan host CLEAR, and its refusals CMD_ERR, WRITE_ERR, FIELD_ERR and
       CAPTURE_ERR
     - cov_sh_clear, cov_sh_cmd_err, cov_sh_write_err, cov_sh_field_err,
       cov_sh_capture_err
     - psn.unit.node, psn.unit.scan_host
   * - Shift results in unload mode, a passing and a failing compare, a
       capture pulse, and a disable inside the capture sequence
     - cov_sh_unload, cov_sh_compare_pass, cov_sh_compare_fail,
       cov_sh_capture, cov_sh_disable_in_sequence
     - psn.unit.scan_host
   * - Repair host commands CLEAR, TRANSFER, LOAD_CLEAR and APPLY
     - cov_rh_clear, cov_rh_transfer, cov_rh_load_clear, cov_rh_apply
     - psn.sys.sys_cols
   * - Repair host refusals CMD_ERR, TRANSFER_ERR and WRITE_ERR
     - cov_rh_cmd_err, cov_rh_transfer_err, cov_rh_write_err
     - psn.top.cover_rh_refusals, psn.top.err_write_ro,
       psn.top.rep_unrepairable
   * - Analyzer outcomes clean, rows only, IOs only, rows and IOs,
       unrepairable, and a repair added to spares already in use
     - cov_rh_outcome_clean, cov_rh_outcome_rows, cov_rh_outcome_ios,
       cov_rh_outcome_both, cov_rh_outcome_unrepairable, cov_rh_outcome_added
     - psn.sys.sys_mixed, psn.top.rep_cmd_meets_event, psn.top.rep_full_rate
   * - A record injected by a load, and slots skipped as interrupted, for bad
       parity and for a node that is not a repair host
     - cov_fuse_record, cov_fuse_skip_interrupted, cov_fuse_skip_parity,
       cov_fuse_skip_node
     - psn.top.cover_fuse_skips_full
   * - Fuse commands RELOAD and PROGRAM, REFUSED, and the fuse WRITE_ERR
     - cov_fuse_reload, cov_fuse_program, cov_fuse_refused,
       cov_fuse_write_err
     - psn.top.cover_fuse_skips_full, psn.top.fuse_timing_prod
   * - PROGRAM ending in DONE, VERIFY_FAIL and FULL
     - cov_fuse_done, cov_fuse_verify_fail, cov_fuse_full
     - psn.top.cover_fuse_skips_full, psn.top.rep_verify_fail_data
   * - A reset during a fuse load and during a program pulse
     - cov_fuse_reset_in_load, cov_fuse_reset_in_pulse
     - psn.top.rep_reset_mid_load, psn.top.rep_reset_mid_program

Notes on the cover points
=========================

A header and a register value are a single word at W = 32, so the gap labels
``cov_gap_header`` and ``cov_gap_register`` are hit on the rows of W = 8 and
16 only.

The field labels are sampled at the last word of a shift frame whose shift
follows in the next cycle, so a field that does not fit and a shift refused
inside the capture sequence do not count. The host's mode is kept in the
cover module from its SH_CTRL writes. A field straddles when its first and
last bits lie in different words, and it ends on a word's last bit when its
last bit is bit W - 1 of a word.

The analyzer outcomes are sampled when a TRANSFER is written or RH_STATUS is
read, which is when a test observes them. ``cov_rh_outcome_added`` needs a
repairable solution that enables more spares than the repair register
enabled at CLEAR.

The reset labels are sampled at the first clock edge with ``rst_n`` low,
against the load or pulse of the cycle before. Their state flops start at 0
and are not reset, because the reset is what they observe.

Line and branch coverage
========================

``make coverage`` runs the scan network's unit, top-level and system tests
under Verilator with line, branch and user coverage and merges the data of
every run. It builds each testbench once per configuration row that a test
names, and takes its tests from the same lists as ``make test``. A run passes
on exit code 0, a ``TEST PASSED`` line and no error or assertion failure in
its log. Coverage is taken in the RTL and the cover modules only, because
the testbenches and checkers are built with it switched off
(``dv/psn/cov/psn_cov.vlt``). The figures are counted per file of the scan
network's file list, with the instances of a module added, and both must
reach 90 %.
``ast_psn.v`` holds no procedural block and has no coverage point.

The following table gives the figures of the last ``make coverage`` run.

.. list-table::
   :header-rows: 1
   :widths: 34 18 12 18 12 6

   * - File
     - Lines
     - %
     - Branches
     - %
     - Excluded points
   * - ``ast_reset_sync.v``
     - 7 of 7
     - 100.0
     - 2 of 2
     - 100.0
     - 0
   * - ``ast_psn_ingress.v``
     - 147 of 147
     - 100.0
     - 55 of 55
     - 100.0
     - 0
   * - ``ast_psn_root_regs.v``
     - 31 of 31
     - 100.0
     - 16 of 16
     - 100.0
     - 0
   * - ``ast_psn_egress.v``
     - 7 of 7
     - 100.0
     - 2 of 2
     - 100.0
     - 0
   * - ``ast_psn_fuse_unpack.v``
     - 82 of 82
     - 100.0
     - 33 of 33
     - 100.0
     - 4
   * - ``ast_psn_fuse_inject.v``
     - 56 of 56
     - 100.0
     - 17 of 18
     - 94.4
     - 0
   * - ``ast_psn_fuse_pgm.v``
     - 61 of 61
     - 100.0
     - 37 of 37
     - 100.0
     - 1
   * - ``ast_psn_fuse.v``
     - 86 of 86
     - 100.0
     - 52 of 52
     - 100.0
     - 1
   * - ``ast_psn_field.v``
     - 20 of 20
     - 100.0
     - 7 of 7
     - 100.0
     - 0
   * - ``ast_psn_scan_host.v``
     - 145 of 145
     - 100.0
     - 72 of 73
     - 98.6
     - 0
   * - ``ast_psn_bira_sub.v``
     - 73 of 73
     - 100.0
     - 40 of 40
     - 100.0
     - 0
   * - ``ast_psn_bira.v``
     - 78 of 78
     - 100.0
     - 17 of 17
     - 100.0
     - 12
   * - ``ast_psn_repair_host.v``
     - 109 of 109
     - 100.0
     - 51 of 51
     - 100.0
     - 0
   * - ``ast_psn_node.v``
     - 22 of 22
     - 100.0
     - 14 of 14
     - 100.0
     - 0
   * - All files
     - 924 of 924
     - 100.0
     - 415 of 417
     - 99.5
     - 18

Lines are left out of the figures only with a written reason, in
``dv/cov/psn_exclusions.txt``. The following table gives them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Lines
     - Reason
   * - ``ast_psn_bira.v`` 49 to 85
     - The functions ``ones_in``, ``order_count`` and ``order_of`` only
       compute localparams, so they run at elaboration and never in a
       simulation.
   * - ``ast_psn_fuse_unpack.v`` 100 to 110
     - The function ``repair_ids`` only computes a localparam.
   * - ``ast_psn_fuse.v`` 222
     - No assignment sets the load state to 5, 6 or 7, so the default item
       is unreachable.
   * - ``ast_psn_fuse_pgm.v`` 236
     - No assignment sets the program state to 7, so the default item is
       unreachable.

Two branch arms stay unhit and are counted in the figures. The implicit else
arm at line 174 of ``ast_psn_fuse_inject.v`` is unreachable, because
``inj_valid`` is high exactly when the part is neither ``PART_IDLE`` nor
``PART_WAIT`` and ``PART_WAIT`` sets ``choose``. It is not excluded, because
an exclusion takes every point of its line and the taken arm on the same line
is hit. The saturation arm at line 344 of ``ast_psn_scan_host.v`` needs
2^32 - 1 shifts, more than 4·10^9 cycles even at P = 1, which no simulation
reaches.
