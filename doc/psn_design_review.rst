.. ===========================================================================
.. psn_design_review.rst : scan network review findings and their tests
.. ===========================================================================

###########################
Astoria-PSN design review
###########################

.. sectnum::

Findings
========

The scan network plan was reviewed before design work by a reviewer who had
no part in it, working concrete cases through it. Every finding was fixed in
the plan and in the Astoria-PSN interface specification, and each row names
the tests or runs that would fail if the fault came back. Test names are
those printed by ``make test``. Each top-level test runs in the simulator
(``psn.top.NAME``) and under Verilator (``psn.vtop.NAME``).

The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - PR1
     - Root registers read at the egress but written at the ingress. A status read followed at once by a write-1-to-clear returned 0, but 1 with a gap of N cycles between them, and a frame format write followed at once by a SCAN header labelled the frames with the old P.
     - high
     - Every root register access is served at the ingress in stream order, and the read data travels the chain. A packet for an absent node is flagged at decode.
     - psn.top.pr1_status_clear_b2b, psn.top.pr1_status_clear_gap, psn.top.pr1_frame_scan_b2b, psn.top.pr1_frame_scan_gap, psn.top.err_absent
   * - PR2
     - The memory BIST's power-on March C- started with the reset while the fuse load still had a spare IO switched out, so a correctly repaired part failed every boot. RELOAD also stepped a node back from its newer record to the older one during the load.
     - high
     - The memory BIST's power-on start follows ``repair_done`` (an integration rule in both datasheets). Loads go to per-host load registers, and a broadcast APPLY moves each into its repair register in one cycle at the end. Repair registers never change while their memory is in use.
     - psn.sys.sys_rows, psn.sys.sys_cols, psn.sys.sys_mixed, psn.top.rep_reload_appended
   * - PR3
     - P = 1 and C = 2 at full rate left scan enable low at one edge only, so the core's launch and capture pulses became a shift, the response was lost and later unloads were off by one bit.
     - medium
     - Each scan host times its core's capture sequence from its own registers (settle, capture enable, pulse wait, settle). A shift frame that ends inside the sequence is flagged and not shifted.
     - psn.top.pr3_capture_too_short, psn.top.pr3_capture_long_enough, psn.top.scan_reset_format, psn.unit.scan_host
   * - PR4
     - A tester stream that started during a fuse load lost its header, and the root decoded frame words as a header. With an 8-bit CRC one such header in 256 was accepted and could write a repair register or start a fuse program.
     - medium
     - The root enters the SYNC search after reset, after any dropped word and at both ends of a fuse load, so every stream begins with SYNC.
     - psn.top.pr4_stream_in_load, psn.top.reset_first_words, psn.top.reset_mid_packet, psn.top.err_crc_resync
   * - PR5
     - Eight scan hosts and 24 repair hosts need 32 identifiers with 0 the root and 31 broadcast, so the 31st node aliased broadcast and a write to its repair register went to every repair host.
     - low
     - At most 30 nodes in all, checked at elaboration.
     - psn.elab.refused (configuration row OVERSIZE, 31 nodes)
