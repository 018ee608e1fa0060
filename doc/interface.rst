.. ===========================================================================
.. interface.rst : Astoria-MBIST datasheet and specification
.. ===========================================================================

######################################
Astoria-MBIST interface specification
######################################

.. sectnum::

.. contents::
   :local:
   :depth: 1

Design
======

Astoria-MBIST is a microcoded memory BIST controller for up to eight
single-port SRAMs of up to 65,536 words by 72 bits. It issues one memory
operation per clock cycle, with no idle cycle between march elements. March
elements are constants in an element ROM. Their order, directions, address
orders, backgrounds and loop structure come from a 16-entry order file that is
written through the register map. The reset value of the order file is the
power-on program, so a run can start without any register write.

One controller is instantiated per memory cluster. Every SRAM is reached
through a collar that sits between the SRAM and its functional master. In
functional mode the collar is a wire with one multiplexer. In test mode the
SRAM is driven from the controller and the functional master is held off by a
request and acknowledge handshake.

Software reaches the block through an APB4 completer and, on the tester,
through a serial test data register (TDR) driven by the chip's TAP. Both
reach one register bus. The chip's reset controller starts the power-on test
with a pin and reads two pins, ``done`` and ``pass``.

Ports are grouped. All ports of a group are tested in parallel by the same
op stream, and groups are tested one after another in ascending group number.

Configuration
=============

The geometry of every port is a set of constants in the localparam include
file ``ast_cluster_cfg.vh``. It holds one table per memory cluster, and the
top-level parameter ``CLUSTER`` selects one.

The following fields are given per port.

=============  ===============  ===================================================
Field          Range            Meaning
=============  ===============  ===================================================
WORDS          16 to 65,536     number of words, equal to rows times column mux
CMUX           1, 2, 4 to 32    column mux, a power of two
WIDTH          1 to 72          data bits per word
LAT            1 to 3           read latency in cycles
GROUP          0 to 7           parallel group
=============  ===============  ===================================================

Ports of one group have equal WORDS and CMUX. Their WIDTH and LAT may differ.
The group latency Lg is the largest LAT of the group's ports. The address
width of a group is ``A = ceil(log2(WORDS))``.

The four production clusters are these.

=======  =======================  =====  ==================================================
CLUSTER  Cluster                  Ports  Geometry (words x bits, column mux, latency, group)
=======  =======================  =====  ==================================================
0        ADC capture buffers      4      4 x (16,384 x 64, mux 16, lat 1), groups 0 0 1 1
1        FFT working memory       8      8 x (4,096 x 72, mux 8, lat 2), groups 0 0 1 1 2 2 3 3
2        Processor TCM            3      2 x (32,768 x 39, mux 16, lat 1) group 0,
                                         65,536 x 72 (mux 32, lat 1) group 1
3        DMA staging buffers      3      2,048 x 64 (mux 4, lat 2) and 2,048 x 64 (mux 4,
                                         lat 3) group 0, 1,536 x 32 (mux 4, lat 3) group 1
=======  =======================  =====  ==================================================

Address and physical layout
---------------------------

A word address is ``{row, column}``. The column is the low ``log2(CMUX)`` bits
and the row is the rest. Bit ``j`` of column ``c`` of a row sits in physical
array column ``j * CMUX + c``. Backgrounds, the SRAM fault models of the
testbench and the neighbourhood of a cell use this layout. Rows run from 0 to
``WORDS / CMUX - 1`` and need not be a power of two.

Ports
=====

The top module is ``ast_mbist`` with one parameter, ``CLUSTER``. Its pins are
sized for eight ports. Pins of a port number at or above the cluster's port
count are unused: their outputs are driven low and their inputs are ignored.

Per-port buses are flattened. Port ``p`` uses bits ``[p*16 +: 16]`` of an
address bus, ``[p*72 +: 72]`` of a data or mask bus and bit ``p`` of a
one-bit-per-port bus. Data bits at or above a port's WIDTH pass through in
functional mode and are driven low by the controller in test mode.

Every input is sampled at the rising edge of its clock and every output
changes after a rising edge, except the functional bypass, which is a
combinational path from the functional pins to the memory pins and back.

The following table lists the clock, reset and power-on pins.

================  =====  =====  ==============================================
Pin               Dir    Width  Description
================  =====  =====  ==============================================
clk               in     1      controller and memory clock, 96 MHz
rst_n             in     1      active-low reset of the clk domain
por_start         in     1      power-on start request, level, rising edge starts
done              out    1      STATUS.DONE
pass              out    1      STATUS.PASS
================  =====  =====  ==============================================

The following table lists the APB4 completer pins. They are in the clk domain.

================  =====  =====  ==============================================
Pin               Dir    Width  Description
================  =====  =====  ==============================================
psel              in     1      select
penable           in     1      access phase
pwrite            in     1      write
paddr             in     12     byte address, bits 1:0 ignored
pwdata            in     32     write data
pstrb             in     4      write byte strobes
pprot             in     3      ignored
prdata            out    32     read data, valid in the access phase
pready            out    1      high except while the clk domain is in reset
pslverr           out    1      error response, see the register map
================  =====  =====  ==============================================

The following table lists the serial test data register pins. They are in the
tck domain and come from the chip's TAP controller.

================  =====  =====  ==============================================
Pin               Dir    Width  Description
================  =====  =====  ==============================================
tck               in     1      TAP clock
trst_n            in     1      active-low TAP reset
tdr_sel           in     1      this data register is selected by the TAP
tdr_capture       in     1      Capture-DR state
tdr_shift         in     1      Shift-DR state
tdr_update        in     1      Update-DR state
tdi               in     1      serial input, shifted in at the rising edge of tck
tdo               out    1      serial output, the register's bit 0
================  =====  =====  ==============================================

The following table lists the pins of port ``p``. All are in the clk domain.

================  =====  =====  ==============================================
Pin               Dir    Width  Description
================  =====  =====  ==============================================
func_req          in     8      functional request (chip select)
func_we           in     8      functional write enable
func_addr         in     8x16   functional address
func_wdata        in     8x72   functional write data
func_wmask        in     8x72   functional bit write enable, 1 writes the bit
func_rdata        out    8x72   read data to the functional master
mem_req           out    8      SRAM chip select
mem_we            out    8      SRAM write enable
mem_addr          out    8x16   SRAM address
mem_wdata         out    8x72   SRAM write data
mem_wmask         out    8x72   SRAM bit write enable
mem_rdata         in     8x72   SRAM read data
hold_req          out    8      the controller asks the master to hold off
hold_ack          in     8      the master grants the hold
fail_event_valid  out    8      a failing read of the port (see Fail events)
fail_event_addr   out    8x16   word address of the failing read
fail_event_bits   out    8x72   1 where the read data differed from the
                                expected data
================  =====  =====  ==============================================

SRAM timing
-----------

The SRAM samples ``mem_req``, ``mem_we``, ``mem_addr``, ``mem_wdata`` and
``mem_wmask`` at a rising edge ``e``. A write changes the bits whose mask bit
is 1. A read of latency L presents its data on ``mem_rdata`` after edge
``e + L - 1``, and the data is sampled by the collar at edge ``e + L``. The
value of ``mem_rdata`` at other edges is not used by the controller.

Clocks and resets
=================

There are two clocks, ``clk`` and ``tck``, and they are asynchronous. Every
crossing goes through the synchronizer wrapper ``ast_sync``.

Both resets are asserted asynchronously and released synchronously. ``rst_n``
is synchronized inside the block. Its synchronizer releases at the second
rising edge of ``clk`` after ``rst_n`` rises, so the third edge is the first
at which the clk domain acts. ``trst_n`` is handled the
same way in the tck domain.

The following table gives what each reset does on its own.

===========================  ==================================================
Reset                        Effect
===========================  ==================================================
rst_n low                    Every clk-domain register takes its reset value.
                             Every collar returns to bypass at once, so
                             functional traffic passes during the reset.
                             ``hold_req``, ``done`` and ``pass`` are low.
                             ``pready`` is low, so no APB transfer completes.
                             The TDR reports the clk side as not ready and
                             drops commands. A run in progress is lost and the
                             contents of the tested memories are undefined.
rst_n high again             The order file holds the power-on program. A start
                             in the first cycle out of reset is accepted. The
                             TDR's handshake restarts from 0 on both sides, so
                             the last TDR command is never replayed, and the
                             TDR's CORE_RESET bit is set.
trst_n low                   The TDR's shift register, result and sticky bits
                             are cleared. Its handshake is not reset, so a
                             command already issued is performed exactly once.
                             The clk side is not affected.
trst_n high again            No command is created or lost (see Resets of the
                             TDR).
===========================  ==================================================

Collars and the hold handshake
==============================

Functional bypass
-----------------

In functional mode the memory pins of a port follow its functional pins through
one multiplexer and ``func_rdata`` is ``mem_rdata``. The multiplexer select is a
flop reset to functional mode. While the port is in test mode, a functional
request (``func_req`` high) does not reach the SRAM and sets the port's bit in
BLOCKED. It changes no test result. The master repeats the access after the
port is released.

Hold handshake
--------------

Before a group is tested the controller raises ``hold_req`` of every enabled
port of the group. The master finishes its current access, then raises
``hold_ack`` and keeps it high until it samples ``hold_req`` low. It must drop
``hold_ack`` at the first edge that samples ``hold_req`` low. A master held in
reset drives ``hold_ack`` high, and a master that leaves reset while it samples
``hold_req`` high keeps ``hold_ack`` high.

The group is granted at the first edge ``g`` at which, for every enabled port
of the group, ``hold_ack`` is sampled high and ``hold_req`` was already high
before that edge. A ``hold_ack`` that is high at the edge where ``hold_req``
rises is not a grant, so an acknowledge left over from an earlier run is never
taken for a new one. ``hold_req`` stays low for at least one cycle between two
holds of the same port.

The port is in test mode from edge ``g + 1`` to the edge after its release.
The release is the edge at which ``hold_req`` falls.

Grant timeout
-------------

GRANT_TIMEOUT bounds the wait. With ``hold_req`` raised at edge ``h`` and a
timeout of T (non-zero), a group that is not granted at any edge from
``h + 1`` to ``h + T`` is released at edge ``h + T``. No op is issued to it,
its enabled ports are set in UNTESTED, STATUS.TIMEOUT is set, and the run goes
on with the next group. A grant at edge ``h + T`` wins. A timeout of 0 waits
without limit. The reset value is 1,024 cycles.

Register map
============

Registers are 32 bits wide at word-aligned byte addresses. Reserved bits read
as 0 and writes to them are ignored. ``pstrb`` selects the bytes written. A
write whose strobes cover no implemented bit has no effect. Reads have no side
effect. A read returns the registers as they stand in its access phase, after
the edge before its access edge.

``pslverr`` is raised, and the write has no effect, for a write to an address
that is not in the map, a write to a read-only register, and a write to a
configuration register (PORT_EN, GRANT_TIMEOUT, PAUSE0, PAUSE1, LOOP0, LOOP1,
MASK0 to MASK2, SEED, ORDER0 to ORDER15, IO_SELECT, TR_CTRL, TR_BASE) while
STATUS.BUSY is set or a start is pending (see Starting). A read of an address
not in the map returns 0 with ``pslverr``. A write to CTRL while busy is never
refused: its MODE and TRANSPARENT fields are ignored and its command bits act
as described below.

The registers are listed below. Access: RW read and write, RO read only, WO
write only (reads 0), W1C write 1 to clear, W1 write 1 to act (reads 0).

======  ===============  ======  ============  ===========================================
Offset  Name             Access  Reset         Description
======  ===============  ======  ============  ===========================================
0x000   ID               RO      see fields    block identification
0x004   CTRL             RW      0x00000000    mode and commands
0x008   STATUS           RO      0x00000000    run status
0x010   PORT_EN          RW      all ports     ports included in a run
0x014   UNTESTED         RO      0x00000000    ports left untested by the last run
0x018   BLOCKED          W1C     0x00000000    functional access blocked during a hold
0x01C   GRANT_TIMEOUT    RW      0x00000400    grant timeout in cycles, 0 waits forever
0x020   PAUSE0           RW      0x00000001    pause count 0
0x024   PAUSE1           RW      0x00000001    pause count 1
0x028   LOOP0            RW      0x00000100    background loop
0x02C   LOOP1            RW      0x00000100    order loop
0x030   MASK0            RW      0x00000000    MASK register bits 31:0
0x034   MASK1            RW      0x00000000    MASK register bits 63:32
0x038   MASK2            RW      0x00000000    MASK register bits 71:64
0x03C   SEED             RW      0x00000001    random data seed
0x040   ORDER0..15       RW      see below     order file, entry n at 0x040 + 4n
0x080   SKIP_LO          RO      0x00000000    SKIP position bits 31:0
0x084   SKIP_HI          RO      0x00000000    SKIP position, upper fields
0x088   RESUME_LO        RO      0x00000000    RESUME position bits 31:0
0x08C   RESUME_HI        RO      0x00000000    RESUME position, upper fields
0x090   FAIL_INFO        RO      0x00000000    FIFO head: port, entry, op, loops, valid
0x094   FAIL_ADDR        RO      0x00000000    FIFO head: address
0x098   FAIL_BITS0       RO      0x00000000    FIFO head: failing bits 31:0
0x09C   FAIL_BITS1       RO      0x00000000    FIFO head: failing bits 63:32
0x0A0   FAIL_BITS2       RO      0x00000000    FIFO head: failing bits 71:64
0x0A4   FAIL_POS_LO      RO      0x00000000    FIFO head: op number bits 31:0
0x0A8   FAIL_POS_HI      RO      0x00000000    FIFO head: op number bits 39:32
0x0AC   FAIL_POP         W1      -             bit 0 pops the FIFO head
0x100   FAIL_TOTAL0..7   RO      0x00000000    failing reads of port n, at 0x100 + 4n
0x120   FAIL_ROWS0..7    RO      0x00000000    failing rows of port n, at 0x120 + 4n
0x140   IO_SELECT        RW      0x00000000    port of the per-bit counters
0x144   COUNT_CLEAR      W1      -             bit 0 clears every counter
0x150   MISR0..2         RO      0x00000000    MISR bits 31:0, 63:32, 71:64
0x180   TR_CTRL          RW      0x00000000    transparent port and slice size
0x184   TR_BASE          RW      0x00000000    transparent slice base
0x188   TR_WINDOW        RO      0x00000000    hold window of the last transparent run
0x18C   TR_STATUS        RO      0x00000000    transparent result
0x200   IO_COUNT0..71    RO      0x00000000    failing reads of bit n, at 0x200 + 4n
======  ===============  ======  ============  ===========================================

ID
--

The ID register is a constant.

=======  ========  ===============================================
Bits     Field     Value
=======  ========  ===============================================
7:0      VERSION   0x01
11:8     PORTS     number of ports of the selected cluster
15:12    CLUSTER   the CLUSTER parameter
31:16    TAG       0xA57B
=======  ========  ===============================================

CTRL
----

The CTRL fields are these.

=====  ===========  ======  ======================================================
Bits   Field        Access  Description
=====  ===========  ======  ======================================================
0      START        W1      start a run with the configuration after this write
1      ABORT        W1      end the run in progress
2      CONTINUE     W1      rerun the stopped pass (stop-on-fail)
5:4    MODE         RW      0 normal, 1 stop-on-fail, 2 rerun-and-skip, 3 refused
6      TRANSPARENT  RW      1 runs the transparent test instead of a march run
=====  ===========  ======  ======================================================

A write with START and new MODE or TRANSPARENT values starts with the new
values. When START and ABORT are written together, with or without CONTINUE,
only START acts if the block is idle. Only ABORT acts if it is busy, and ERR
is left unchanged.

STATUS
------

The STATUS fields are these. DONE, PASS, ABORTED, TIMEOUT, OVERFLOW and
FAIL_SEEN are cleared when a start is accepted.

=====  ===========  ==============================================================
Bits   Field        Description
=====  ===========  ==============================================================
0      BUSY         a run is in progress, from the accepted start to DONE
1      DONE         the last run has ended, or the last start was refused while idle
2      PASS         the last run completed, tested every enabled port and saw no
                    failing read
3      STOPPED      stop-on-fail has stopped the pass, waiting for CONTINUE or ABORT
4      WAIT_DRAIN   rerun-and-skip waits for the FIFO to be emptied
5      OVERFLOW     a record at or after SKIP found no FIFO slot in this run
6      ABORTED      the last run was ended by ABORT
7      FAIL_SEEN    a failing read was compared in this run
11:8   ERR          code of the last refused start, 0 after an accepted start
14:12  GROUP        the group whose ``hold_req`` was raised last
15     TIMEOUT      a grant timeout left a group untested in this run
20:16  FIFO_COUNT   records in the fail FIFO, 0 to 16
=====  ===========  ==============================================================

PASS is 1 only when DONE is 1, the run was neither aborted nor refused, no
port is set in UNTESTED and FAIL_SEEN is 0. A run in transparent mode also
needs TR_STATUS.MISMATCH to be 0.

FAIL_SEEN and OVERFLOW are set at the stage F edge of the record that sets
them (see Pipeline and exact timing), and TIMEOUT at the timeout edge
``h + T``. STOPPED and WAIT_DRAIN are set at the stage F edge of the last
issued op. STOPPED clears at the CONTINUE edge ``c`` and WAIT_DRAIN at the
rerun edge.

Other registers
---------------

PORT_EN bit ``p`` includes port ``p`` in the next run. Bits at or above the
port count read 0. UNTESTED is set at DONE to the enabled ports whose group
did not complete its pass (grant timeout, ABORT, or a group not reached), and
is cleared by an accepted start.

LOOP0 holds FIRST in bits 2:0 and COUNT in bits 11:8. LOOP1 holds FIRST in
bits 4:0 and COUNT in bits 12:8. Their use is described in the program model.

MASK0 to MASK2 form the 72-bit MASK register (MASK2 bits 7:0 are MASK bits
71:64). SEED bits 15:0 select the random data pattern.

SKIP_HI and RESUME_HI hold op number bits 39:32 in bits 7:0 and the port in
bits 10:8. RESUME_HI bit 16 is VALID, set when RESUME has been latched in the
current pass.

FAIL_INFO holds the head record's port in bits 2:0, order-file entry in bits
7:4, op index within the element in bits 10:8, background loop counter in bits
15:12, order loop counter in bits 20:16 and VALID in bit 31. FAIL_ADDR holds
the address in bits 15:0. FAIL_POS_HI holds op number bits 39:32 in bits
7:0. All FAIL registers read 0 when the FIFO is empty. A pop of an empty FIFO
has no effect.

Programs
========

Element ROM
-----------

An element is one to six operations applied to each address before the next
address. Each operation is a read or a write with two polarities and a bit
class. The ROM holds 21 elements at indices 0 to 20. An index of 21 or above
is refused at start.

The bit class divides the data bits of a word into class A and class B.

=====  ======  ==============================================================
Code   Class   Class A bits
=====  ======  ==============================================================
0      ALL     every bit (class B is empty)
1      EVEN    even bit numbers j
2      ODD     odd bit numbers j
3      MASK    bits whose MASK register bit is 1
=====  ======  ==============================================================

A write writes class A bits with polarity PA and leaves class B bits
unchanged. A read expects polarity PA on class A bits and PB on class B bits.

The ROM contents are these, in march notation. ``w1e`` writes 1 to the even
bits, ``w0o`` writes 0 to the odd bits, ``wm1`` writes 1 to the MASK bits,
``r(e1 o0)`` reads expecting 1 on even and 0 on odd bits, and ``r(m1 u0)``
reads expecting 1 on MASK bits and 0 on the others.

=====  =============================  ==============================================
Index  Operations                     Used by
=====  =============================  ==============================================
0      w0                             every march, initial write
1      w1                             initial write of inverse data
2      r0                             March X, Y, C-, SS final read
3      r1                             retention read
4      r0 w1                          MATS+, March X, C-
5      r1 w0                          MATS+, March X, C-
6      r0 w1 r1                       March Y
7      r1 w0 r0                       March Y
8      r0 w1 w0 w1                    March A
9      r1 w0 w1                       March A, B
10     r1 w0 w1 w0                    March A, B
11     r0 w1 w0                       March A, B
12     r0 w1 r1 w0 r0 w1              March B
13     r0 r0 w0 r0 w1                 March SS
14     r1 r1 w1 r1 w0                 March SS
15     w1e r(e1 o0)                   mask test
16     w1o r1                         mask test
17     w0e r(e0 o1)                   mask test
18     w0o r0                         mask test
19     wm1 r(m1 u0)                   mask test with the MASK register
20     wm0 r0                         mask test with the MASK register
=====  =============================  ==============================================

In the ROM an element is 33 bits: the op count (1 to 6) in bits 2:0 and op ``j`` in bits ``[3 + 5j +: 5]``. An op is ``{RD, CLS[1:0],
PA, PB}`` from bit 4 down to bit 0. Unused op slots are 0.

Order file
----------

The order file has 16 entries. Bits 31:30 of an entry give its kind. Fields
not listed are reserved.

=======  ===========  =========================================================
Kind     Bits 31:30   Fields
=======  ===========  =========================================================
ELEMENT  0            4:0 ROM index, 5 DOWN, 6 INV (random inversion),
                      10:8 ORDER, 14:12 BG
LOOP     1            0 LEVEL (0 background loop, 1 order loop), 7:4 TARGET
PAUSE    2            0 SEL (0 uses PAUSE0, 1 uses PAUSE1)
END      3            none
=======  ===========  =========================================================

ORDER codes are 0 linear column-fast, 1 linear row-fast, 2 address complement,
3 2^i increment, 4 Gray, 5 cellular automaton, 7 the order loop's variable.
Code 6 is refused. BG codes are 0 solid, 1 checkerboard, 2 row stripe,
3 column stripe, 4 random, 7 the background loop's variable. Codes 5 and 6 are
refused.

The program runs from entry 0 and ends at the first END entry, or after entry
15. Entries after the first END are never read or checked.

The reset value of the order file is the power-on program, March C- in linear
column-fast order with a solid background (k = 10).

=====  ============  =============================
Entry  Value         Meaning
=====  ============  =============================
0      0x00000000    up (w0)
1      0x00000004    up (r0 w1)
2      0x00000005    up (r1 w0)
3      0x00000024    down (r0 w1)
4      0x00000025    down (r1 w0)
5      0x00000002    up (r0)
6..15  0xC0000000    END
=====  ============  =============================

Loops
-----

There are two loop levels, each with an iteration counter ``c`` and a
variable ``v = FIRST + c``. Level 0 is the background loop (LOOP0) and level
1 is the order loop (LOOP1). Both counters are 0 at the start of a pass.

When a LOOP entry at index ``l`` with level ``x`` and target ``t`` is reached
and ``c_x < COUNT_x - 1``, then ``c_x`` is incremented and the program goes on
at entry ``t``. Otherwise ``c_x`` returns to 0 and the program goes on at
entry ``l + 1``.

An element whose BG is 7 uses background ``v_0``. An element whose ORDER is 7
uses order ``v_1``. The 2^i order always takes ``i = v_1``. Outside a loop's
body its variable is FIRST.

LOOP0 COUNT is 1 to 15. LOOP1 COUNT is 1 to 16, or 0 for "every address bit
of the group", which runs ``A`` iterations for a group of address width ``A``,
so one program covers groups of different sizes.

Pauses
------

A PAUSE entry waits exactly the number of cycles in PAUSE0 or PAUSE1, between
the last op of the element before it and the first op of the element after
it. During a pause no op issues. A pause of P cycles leaves P cycles in which
the memory sees no operation from the controller.

Program check
-------------

A start is refused, with no hold request and an error code in STATUS.ERR, when
any rule below is broken. When several rules are broken the lowest code is
reported. The check of the configuration registers is a two-stage pipeline
that runs on their registered values. Every configuration write accepted
without ``pslverr`` at edge ``w`` restarts it, even one whose strobes cover no
implemented bit, and the check of the new values is complete after edge
``w + 2``. A start never acts on an older
check: it waits until the check is complete (see Starting). The MODE and
TRANSPARENT rules are applied at the start edge to the values in force after
it, so a START in the CTRL write that sets MODE is checked against the new
MODE.

====  =============  ==========================================================
Code  Name           Refused when
====  =============  ==========================================================
1     BUSY           a run is in progress
2     PORTS          PORT_EN selects no existing port
3     ENTRY          an entry has a ROM index of 21 or more, ORDER 6, or BG 5
                     or 6
4     LOOP           a LOOP's TARGET is not below its own index, a loop body
                     (TARGET to the LOOP's index minus 1) holds no ELEMENT, two
                     loop bodies overlap without one containing the other, a
                     loop contains another loop of its own level, LOOP0 COUNT
                     is 0, LOOP1 COUNT is over 16, or a loop variable used by
                     an ELEMENT's BG 7 or ORDER 7 can take a value that is
                     not a defined code (BG 0 to 4, ORDER 0 to 5)
5     PAUSE          a PAUSE entry selects a pause register holding 0, or the
                     entry after a PAUSE is not an ELEMENT
6     ORDER          an element's order cannot run on an enabled group: Gray or
                     automaton on a group whose row count is not a power of
                     two, or 2^i with an ``i`` that can reach ``A`` or more
7     MODE           MODE is 3, TRANSPARENT is set with a MODE other than 0, or
                     MODE is rerun-and-skip and entry 0 is not an ELEMENT whose
                     ops are all writes of class ALL
8     TRANSPARENT    TRANSPARENT is set and the program is not in transparent
                     form (see Transparent mode)
====  =============  ==========================================================

The PAUSE rule keeps element turnaround free of idle cycles. Between two
elements the program passes through at most 15 other entries, the look-ahead
reads one entry per cycle, and every element lasts at least 16 cycles, so the
next element is always resolved in time. A pause is always followed directly
by an element, so two pauses never run back to back.

Shipped programs
================

The programs below are delivered as order-file images. Unlisted entries are
END (0xC0000000). The register values they need are given with them.

Power-on March C- is the reset value of the order file (k = 10).

The decoder-open program runs March C- elements over the up and down 2^i
orders for every address bit, so each address follows its neighbour in bit i
once in each direction. LOOP1 is 0x00000000 (FIRST 0, COUNT every address
bit). Its k is ``1 + 8A + 1`` for a group of address width A.

=====  ============  ==================================
Entry  Value         Meaning
=====  ============  ==================================
0      0x00000000    up (w0), linear
1      0x00000304    up (r0 w1), 2^i
2      0x00000305    up (r1 w0), 2^i
3      0x00000324    down (r0 w1), 2^i
4      0x00000325    down (r1 w0), 2^i
5      0x40000011    LOOP level 1 to entry 1
6      0x00000002    up (r0), linear
=====  ============  ==================================

The NPSF program runs March C- in automaton order with random inversion, so
the neighbourhood of each cell sees pseudo-random patterns (k = 10). It needs
power-of-two row counts.

=====  ============  ==================================
Entry  Value         Meaning
=====  ============  ==================================
0      0x00000540    up (w0), automaton, inverted
1      0x00000544    up (r0 w1)
2      0x00000545    up (r1 w0)
3      0x00000564    down (r0 w1)
4      0x00000565    down (r1 w0)
5      0x00000542    up (r0)
=====  ============  ==================================

The retention program writes a background, waits PAUSE0 cycles, reads and
inverts, waits PAUSE1 cycles and reads the inverse (k = 4). PAUSE0 and PAUSE1
hold the retention time in cycles (96,000,000 for one second at 96 MHz).

=====  ============  ==================================
Entry  Value         Meaning
=====  ============  ==================================
0      0x00000000    up (w0)
1      0x80000000    PAUSE, PAUSE0
2      0x00000004    up (r0 w1)
3      0x80000001    PAUSE, PAUSE1
4      0x00000003    up (r1)
=====  ============  ==================================

The mask test checks every bit write enable with the even, odd and MASK
classes (k = 13). MASK should hold a pattern that is neither all even nor all
odd bits, for example 0x00F0F.

=====  ============  ==================================
Entry  Value         Meaning
=====  ============  ==================================
0      0x00000000    up (w0)
1      0x0000000F    up (w1e r(e1 o0))
2      0x00000010    up (w1o r1)
3      0x00000011    up (w0e r(e0 o1))
4      0x00000012    up (w0o r0)
5      0x00000013    up (wm1 r(m1 u0))
6      0x00000014    up (wm0 r0)
=====  ============  ==================================

Address orders
==============

Every order visits each of the group's ``N = WORDS`` addresses exactly once
per element. A down element visits the up sequence of the same order in
reverse. The sequence depends only on the order, ``i``, and the group's
geometry (rows R, column mux C, ``N = R * C``).

=====  =================  =========================================================
Code   Order              Up sequence
=====  =================  =========================================================
0      linear, col-fast   0, 1, 2, ..., N-1
1      linear, row-fast   row counts fastest: (r 0, c 0), (r 1, c 0), ...,
                          (r R-1, c 0), (r 0, c 1), ..., (r R-1, c C-1)
2      complement         0, N-1, 1, N-2, 2, ... until N addresses are visited
3      2^i increment      for residue ``s`` from 0 to ``2^i - 1``: s, s + 2^i,
                          s + 2*2^i, ... while below N
4      Gray               ``v XOR (v >> 1)`` for v from 0 to N-1
5      automaton          0, then the automaton state sequence from the seed
=====  =================  =========================================================

Orders 4 and 5 need a power-of-two row count. In the 2^i order ``i`` runs from
0 to ``A - 1``. A residue with no address below N is skipped without a cycle.

The automaton has ``A`` cells with a hybrid rule-90/150 vector from a constant
table, one vector per width from 4 to 16. Cell ``m`` of the next state is
``x[m-1] XOR x[m+1] XOR (rule[m] AND x[m])``, with missing neighbours 0. The
sequence starts at 0 (inserted), then the seed state with only cell 0 set, and
steps forward until every non-zero state has been visited. Cells map to
address bits alternately: even cells to row bits and odd cells to column bits,
lowest first, and once one side runs out the remaining cells take the other
side's remaining bits in order.

The rule vectors are these, with bit ``m`` set for a rule-150 cell. Each has
period ``2^A - 1`` from state 1, so its characteristic polynomial is
primitive.

=====  ======  =====  ======  =====  ======
Width  Rule    Width  Rule    Width  Rule
=====  ======  =====  ======  =====  ======
4      0x5     9      0x1     14     0x1
5      0x1     10     0x42    15     0x4
6      0x1     11     0x1     16     0x50
7      0x4     12     0x44
8      0x6     13     0x10
=====  ======  =====  ======  =====  ======

Data
====

Write data and expected read data depend only on the address, the background,
the op's class and polarities, random inversion and the MASK register. They
never depend on time or order.

For bit ``j`` of the word at address ``a`` (row ``r``, column ``c``) with
physical column ``pc = j * C + c``, the background bit is:

=====  ==============  ==============================================
Code   Background      Bit value
=====  ==============  ==============================================
0      solid           0
1      checkerboard    ``(r + pc) mod 2``
2      row stripe      ``r mod 2``
3      column stripe   ``pc mod 2``
4      random          ``rnd(a)`` for every bit
=====  ==============  ==============================================

The data bit is ``bg XOR pol XOR (INV AND rnd(a))``, where ``pol`` is PA for
class A bits and PB for class B bits. With ``y = a XOR SEED`` (16 bits) and
``z = T16(y)``, where ``T16`` is one forward step of the 16-cell automaton of
the rule table, ``rnd(a)`` is the parity of ``z AND rotr(y, 5)``: the XOR over
m of ``z[m] AND y[(m + 5) mod 16]``. The product makes ``rnd`` a quadratic
function of the address, so neighbouring cells get unrelated inversions, which
a parity of address bits alone would not give. Write data bits at or above a
port's WIDTH are 0 on the memory pins.

Run control
===========

Starting
--------

A run is started by a CTRL write with START, or by ``por_start`` sampled high
at an edge where it was sampled low at the edge before. After reset the
earlier sample counts as low, so a ``por_start`` held high through reset
starts a run at the first edge out of reset. Both are start requests, made at
the request edge ``a``: the edge of the APB access phase (or of the register
bus access for the TDR), or the edge that samples ``por_start``.

A request made while idle acts at the start edge

    ``s = max(a, w + 3)``

where ``w`` is the edge of the last configuration write accepted without
``pslverr`` (see Program check), which may be ``a`` itself when a
``por_start`` rise meets a configuration write. After reset no write has taken
effect, so a ``por_start`` held high through reset, or raised in the first
cycle after it, starts at the first edge that samples it high unless a
configuration write is accepted at that same edge. A START written in the APB
access that directly follows a configuration write (``a = w + 2``) starts at
``s = a + 1``. A request made while busy is refused with BUSY at ``a``.

When ``s`` is later than ``a`` the start is pending in the cycles that end at
edges ``a + 1`` to ``s``. A pending start changes no STATUS bit, so the
``done`` and ``pass`` pins keep the previous run's values until ``s``. While
it is pending a configuration write is refused with ``pslverr`` as while busy,
a CTRL write sets MODE and TRANSPARENT as when idle, and a further START or
``por_start`` rise joins it, so one run starts. CONTINUE has no effect. An
ABORT is held, and acts at ``x = s + 1`` if the start is accepted, as if
written then. The start is checked at ``s`` against the configuration and the
MODE and TRANSPARENT values in force at ``s``.

A refused start while idle sets DONE, clears PASS and writes ERR at ``s``. A
refused start while busy writes ERR only and does not disturb the run. An
accepted start clears ERR, DONE, PASS and the per-run status bits, sets BUSY,
clears UNTESTED and SKIP, and raises ``hold_req`` for the first group at edge
``s``.

Groups
------

A run tests each group that has an enabled port, in ascending group number,
and runs the whole program on each. Ports of a group that are not enabled are
neither held nor tested. For each group ``hold_req`` rises at edge ``h``, the
group is granted at edge ``g`` (or times out), the pass runs, and the group is
released at edge ``r``. The next group's ``hold_req`` rises at the same edge
``r``. DONE and PASS are written at the last group's release edge.

Pipeline and exact timing
-------------------------

Each op passes through five stages, counted from the edge ``n`` at which it
loads the issue stage.

=====  ==================  ===========  =========================================
Stage  Unit                Loads at     Holds
=====  ==================  ===========  =========================================
I      issue               n            op, address, write data, tags
M      collar              n + 1        SRAM inputs, sampled by the SRAM at n + 2
C      collar              n + 2 + Lg   read data aligned to the group latency
K      compare             n + 3 + Lg   failing bits per port, op tag
F      fail FIFO, status   n + 4 + Lg   fail records, counters, pass status
=====  ==================  ===========  =========================================

Ops of a pass are numbered from 0. With the grant at edge ``g``, op ``j``
loads stage I at edge ``g + 1 + j + P(j)``, where ``P(j)`` is the number of
pause cycles run before op ``j``. It reaches the memory pins after edge
``g + 2 + j + P(j)``. For a pass of ``K`` ops and ``P`` pause cycles in total
the release edge is

    ``r = g + K + P + Lg + 4``

so a program of k ops per address over N words takes ``k*N + Lg + 4`` cycles
from the grant. A port of latency ``Lp`` in a group of latency ``Lg`` has its
read data delayed by ``Lg - Lp`` cycles in the collar, so all ports of a group
are compared together.

Pass and fail status
--------------------

FAIL_SEEN is set when any port of any read compares unequal in any bit below
its WIDTH, whether or not its record is stored. PASS is written at DONE as
described under STATUS.

Abort
-----

An ABORT written at edge ``x`` while busy stops issue: no op loads stage I at
edge ``x + 1`` or later. Ops already issued complete and are logged. Every
held port is released at edge ``x + Lg + 4`` (the current group's Lg), and
DONE, ABORTED and UNTESTED are written there with PASS low. This holds in
every busy state, including the wait for a grant, a pause, STOPPED and
WAIT_DRAIN. After an ABORT no grant is taken, so a port that was not granted
before the ABORT's edge stays in functional mode. ABORT while idle has no
effect.

Stop-on-fail
------------

In stop-on-fail mode the first failing record at or after SKIP stops issue,
whether or not it finds a FIFO slot. For such a record of op ``j`` (stage I
at edge ``e_j``), no op loads stage I after edge ``e_j + Lg + 4``. Ops already
issued complete and their records are stored while slots remain. When the
last issued op has been logged, STOPPED is set and RESUME is latched: the
position of the first record not stored in this pass, or, if none was dropped,
op number one above the last issued op with port 0. The group stays held.
RESUME is latched at the stage F edge of the first record that finds no slot,
or else at the edge that sets STOPPED or WAIT_DRAIN.

CONTINUE written at edge ``c`` while STOPPED loads SKIP from RESUME, clears
STOPPED and the pass's RESUME, and reruns the group's pass from entry 0 with
op numbers from 0, exactly as if the group had been granted at edge ``c``.
CONTINUE while not STOPPED has no effect. Records below SKIP are not stored,
so the records of all the passes together hold each failing read of the
first pass exactly once, under the assumption stated below.

Rerun-and-skip
--------------

In rerun-and-skip mode a record at or after SKIP that finds no slot sets
OVERFLOW, latches RESUME and stops issue as in stop-on-fail. After the last
issued op has been logged, WAIT_DRAIN is set. At the first edge at which the
FIFO is empty (FIFO_COUNT 0 before that edge) the sequencer loads SKIP from
RESUME, clears WAIT_DRAIN and reruns the pass from entry 0, as if the group
had been granted at that edge. Every rerun therefore stores at least one new
record. The first entry must be an unmasked write-only element (MODE rule).

A rerun does not start from the content the first pass met at the resume
point. The method assumes that every cell whose fault decides a read at or
after the resume point has been rewritten by the program before that read.
March programs that begin with a write element meet this assumption for
faults of one cell. A coupling fault whose aggressor changes in the first
write element depends on the content before the pass, and a rerun can miss
its failing reads.

Normal mode
-----------

In normal mode a record at or after SKIP that finds no slot sets OVERFLOW and
latches RESUME. No later record of the run is stored, even if a pop frees a
slot, so the log never has a gap. The run goes on to its end.

Fail capture
============

Compare
-------

At stage K every enabled port of the group is compared bit by bit below its
WIDTH for every read op. A port with at least one unequal bit gives one fail
record.

=====================  =====  =================================================
Field                  Bits   Meaning
=====================  =====  =================================================
port                   3      port number
address                16     word address
failing bits           72     1 where read data differs from the expected value
entry                  4      order-file entry of the element
op index               3      op within the element, 0 to 5
loop 0 counter         4      background loop counter ``c_0``
loop 1 counter         5      order loop counter ``c_1``
op number              40     position of the op in its pass, from 0
=====================  =====  =================================================

The position of a record is ``(op number, port)``. Records are ordered by
position, which is issue order and then port number.

Fail FIFO
---------

The FIFO holds 16 records and takes up to eight per cycle, at stage F. The
records of one op are stored in port order. A record whose position is below
SKIP is neither stored nor counted as overflow. The free slots at edge ``e``
are 16 minus FIFO_COUNT before that edge: a pop at the same edge does not
make room for a push at that edge, although both take effect. The first record
at or after SKIP that finds no free slot sets OVERFLOW and latches RESUME (if
not yet latched in this pass). SKIP is 0 at the start of a run and for each
new group, and is loaded only by CONTINUE or a rerun.

A record is visible in the FAIL registers from the edge after its stage F
edge when it is the head. FAIL_POP at edge ``e`` removes the head after ``e``.

Fail events
-----------

Every failing read is also reported on the fail event pins of its port, for
a memory repair controller. The pins of port ``p`` are bit ``p`` of
``fail_event_valid``, bits ``[p*16 +: 16]`` of ``fail_event_addr`` and bits
``[p*72 +: 72]`` of ``fail_event_bits``. They are driven from the stage K
registers of the compare.

For a read that loads stage I at edge ``n``, the event is driven after edge
``n + 3 + Lg`` (stage K) and is sampled by the receiver at edge
``n + 4 + Lg``, the stage F edge at which the fail FIFO takes the same
record. It lasts one cycle. ``fail_event_addr`` is the word address of the
read and ``fail_event_bits`` holds the failing bits of the record, with 0 at
and above the port's WIDTH. A port gives at most one event per cycle, and
failing reads in consecutive cycles give events in consecutive cycles. While
``fail_event_valid`` is low, ``fail_event_bits`` is 0 and ``fail_event_addr``
has no meaning.

The event pins are not filtered by the fail FIFO. Every failing read of every
pass gives one event, including reads below SKIP in a rerun, records that
find no free slot, records after OVERFLOW and reads that complete after a
stop-on-fail decision. A cell that fails in several passes is therefore
reported once per pass. COUNT_CLEAR and FAIL_POP do not change the events,
and the run mode changes them only through the passes it runs. A transparent
run gives no event, and its signature records go to the fail FIFO only.

Counters and MISR
-----------------

Per port the block counts failing reads (FAIL_TOTAL) and failing rows
(FAIL_ROWS, a failing read whose row differs from that port's previous failing
row in the same element). The previous failing row is forgotten at every
element start and at every pass start. For the port selected by IO_SELECT it
counts failing reads per data bit (IO_COUNT, 16-bit saturating). FAIL_TOTAL
and FAIL_ROWS saturate at 2^32-1. In stop-on-fail and rerun-and-skip modes
only stored records are counted, so a rerun never counts a failing read
twice. In normal mode every failing read is counted, including those after
OVERFLOW. Counters update at the edge after a record's stage F edge, because
they take the FIFO's registered stored flags. An accepted start does not clear
the counters. COUNT_CLEAR does, takes effect at its write edge, and also drops
the records whose stage F edge is that edge or the edge before it. A record
dropped at its own stage F edge is also left out of FAIL_ROWS' previous
failing row. IO_SELECT written while busy is refused.

The MISR is 72 bits. Its forward step with input word ``d`` is
``s' = L(s) XOR d`` with ``L(s) = (s << 1) XOR (s[71] ? P : 0)``, kept to 72
bits, where P holds the low terms of the primitive polynomial
``x^72 + x^66 + x^25 + x^19 + 1`` (P has bits 66, 25, 19 and 0 set). The
inverse step is exact: with ``t = s' XOR d``, ``s[71] = t[0]`` and
``s = ((t XOR (t[0] ? P : 0)) >> 1)`` with bit 71 set to ``t[0]``. Read data
enters the MISR zero-extended to 72 bits. MISR0 to MISR2 show the state at the
end of the last transparent element. They change at the stage K edge of the
element's last read.

Transparent mode
================

The transparent test checks one port's slice of S consecutive words while
the memory keeps its content. TR_CTRL holds the port in bits 2:0 and the size
code in bits 6:4 (S = 16 << code, codes 0 to 4). TR_BASE holds the slice base,
a multiple of S. Its bits below the S that TR_CTRL holds at the time are
ignored and read 0. PORT_EN, LOOP and PAUSE registers are not used. Only the
selected port is held, and it counts as the enabled port for UNTESTED. A run
with
CTRL.TRANSPARENT set goes through these steps.

1. It holds the port. The window starts at the grant edge ``g``.
2. It runs a prediction pass of S reads in the program's order, up. The MISR
   compacts the content c, and a second MISR compacts its complement
   (``NOT c`` below the port's WIDTH), giving u(c) and u(~c).
3. It runs the transparent march, element by element. Polarity 0 stands for
   the original content of an address and polarity 1 for its complement. A
   write writes the read data of its address from the same element, inverted
   when the write's polarity differs from the read's. Each write is deferred
   by a fixed lag of D = 8 addresses: the engine issues D reads, then
   alternates write(a - D) and read(a), then issues D writes, so an element
   with a read and a write takes exactly 2S cycles and a read-only element S
   cycles. Within D addresses the op order therefore differs from the march,
   which weakens coupling-fault coverage between cells fewer than D addresses
   apart in the visit order.
4. It checks a signature per element over the element's reads, in visit
   order. An up element runs the MISR forward from 0 and must end at u(c) or
   u(~c) by its read polarity. A down element starts at that value, steps
   with the inverse and must end at 0. A mismatch sets TR_STATUS.MISMATCH,
   sets FAIL_SEEN and stores one fail record: port, the slice base as address,
   the signature difference (final state XOR expected) as failing bits, the
   element's entry, op index 0, loop counters 0 and the op number of the
   element's last read. MISMATCH is set at the stage K edge of that read, and
   the record is stored at its stage F edge.
5. It releases the port at edge ``r`` and, at the same edge, advances TR_BASE
   by S, or sets it to 0 when the next slice would not fit below the port's
   WORDS. A run ended by ABORT before the grant or by the grant timeout leaves
   TR_BASE unchanged.

The order is the one fixed ORDER of the program's elements, applied to the
slice as an S-word space with one column (addresses ``base + order(i)``).
Orders 0 (linear), 2 (complement), 4 (Gray) and 5 (automaton with log2(S)
cells) are permitted. Orders 1 and 3 are refused with code 8.

There is no idle cycle between the prediction pass and the first element or
between elements. The release edge is ``g + S + k*S + Lg + 4``, where k is
the number of ops per address of the program. TR_WINDOW holds ``r - g`` of the
last run, which is at most ``(k+1)*S + 16``.

A transparent start is checked by the rules of Program check except PORTS
(code 2) and ORDER (code 6), because PORT_EN is not used and the order runs on
the slice. The program must also meet every rule below, or start is refused
with code 8. Content polarity is tracked from 0 through the program.

* Every entry before END is an ELEMENT. No LOOP or PAUSE entry is allowed, so
  the hold stays bounded.
* Every ELEMENT uses the same fixed ORDER (0, 2, 4 or 5), and INV is 0.
* Each element is one read, or one read then one write.
* Every op has class ALL.
* A read's polarity equals the current content polarity.
* A write sets the content polarity to its own.
* The content polarity is 0 after the last element.
* The size code is 0 to 4 and the port is below the port count.
* S is at most the port's WORDS, the slice (TR_BASE with the bits below S
  cleared, plus S) ends at or below the port's WORDS, and MODE is 0.

TR_STATUS holds MISMATCH in bit 0 (a signature differed in the last run) and
ABORT_HELD in bit 1 (an ABORT arrived during the hold and was held until the
end). Both are cleared by an accepted start. PASS of a transparent run is 1
when it completed with MISMATCH 0.

ABORT before the grant ends the run at once, as in a march run. ABORT after
the grant is held until the transparent run ends, because the run is bounded
and stopping mid-march would leave inverted words. An ABORT held until the
end sets ABORTED, with PASS 0. An ``rst_n`` during the hold leaves the slice
content undefined.

An ABORT that acts at the grant edge ``g`` counts as before the grant. This is
the case for an ABORT held by a pending transparent start when ``hold_ack`` is
already high, because it acts at ``x = s + 1``, which is then also ``g``. The
port is released at ``x + Lg + 4`` without any op, DONE and ABORTED are set
with PASS low, TR_STATUS.ABORT_HELD stays 0 and TR_BASE is unchanged. With a
later grant the held ABORT acts before the grant, with the same result.

Serial test data register
=========================

The TDR is 44 bits long and shifts LSB first from ``tdi`` to ``tdo`` while
``tdr_sel`` and ``tdr_shift`` are high. It acts at rising edges of ``tck``
with ``tdr_sel`` high: Capture-DR (``tdr_capture``) loads the result,
Shift-DR shifts one bit and Update-DR (``tdr_update``) takes the shifted value
as a command. ``tdo`` is bit 0 of the register and changes after a rising
edge.

The command fields are shifted in as follows.

=====  ========  ===============================================================
Bits   Field     Command (shifted in)
=====  ========  ===============================================================
31:0   DATA      write data, written with all four byte strobes
41:32  ADDR      register word address (byte address bits 11:2)
42     WRITE     1 writes, 0 reads
43     CMD       1 takes the command at Update-DR, 0 only reads status
=====  ========  ===============================================================

At Capture-DR the register loads the result. Bits 43:37 read 0.

=====  ===========  ============================================================
Bits   Field        Result (shifted out)
=====  ===========  ============================================================
31:0   RDATA        read data of the last completed command, 0 for a write or
                    an error
32     VALID        the last issued command has completed
33     NOT_READY    the clk side is in reset, or the last issued command has
                    not completed
34     OVERRUN      sticky, a command was dropped at Update-DR
35     CORE_RESET   sticky, the clk side was in reset at a ``tck`` edge since
                    the last capture that cleared it
36     ERROR        the last completed command got an error response
=====  ===========  ============================================================

Handshake
---------

A command with CMD set is taken at Update-DR when NOT_READY is low. It loads
a 43-bit command register, which holds DATA, ADDR and WRITE until the next
taken command. The command is issued at the next ``tck`` edge, the issue edge,
where a request flop toggles. The request toggle crosses to clk through
``ast_sync``. When the synchronized toggle differs from the last one taken,
the clk side samples the command register once and raises its register bus
request. The command fields are stable at that point, because no new command
is taken before VALID is set.

The register bus request is granted in the first cycle without an APB access
phase, so it waits one cycle at most. In the grant cycle the clk side performs
the access, stores the read data and the error bit in response registers and
toggles the acknowledge flop. The acknowledge crosses to tck through
``ast_sync``. The edge after the synchronized acknowledge equals the request
toggle marks the command complete, the next edge passes the completion to the
result flops, and the edge after that loads RDATA and ERROR from the response
registers and sets VALID. NOT_READY stays high from Update-DR up to that edge,
so a capture never shows NOT_READY low with the VALID of an older command.

Every issued command is performed exactly once. From the issue edge to the
register bus access the latency is two to three ``clk`` edges of
synchronization plus one edge to take the request and at most one edge of APB
priority. The acknowledge then needs two to three ``tck`` edges plus three.
A tester polls with CMD 0 until NOT_READY is low.

Either reset can assert at a ``tck`` edge, and its clear reaches the flops of
its domain at slightly different times. Each decision that crosses between the
flops of ``trst_n`` and those of ``rst_n`` is therefore taken in one flop, and
the flops that act on it follow one edge later. These decisions are the take
or drop of a command at Update-DR, the toggle at the issue edge and the load of
a completion. A reset at such an edge gives one of the outcomes given for the
edges before and after it, and never a mixture. This holds while the skew of
each reset tree is less than one ``tck`` period.

The result and sticky bits behave as follows.

* VALID is cleared at the issue edge and set when the command completes. A
  command dropped by a reset of the clk side leaves VALID at 0. Otherwise VALID
  and RDATA keep their values through ``rst_n``.
* A command with CMD set at Update-DR while NOT_READY is high is dropped. It
  never reaches the register bus, and it sets OVERRUN at the next edge.
* CORE_RESET is set at every ``tck`` edge at which the clk side is seen in
  reset, and it also reads 1 while the clk side is seen in reset. The first
  capture at which the clk side is seen out of reset therefore shows 1, and the
  capture after it shows 0 if no new reset came in between.
* A capture clears OVERRUN and CORE_RESET. An event at the edge of the
  capture is kept for the next capture.

Resets of the TDR
-----------------

``trst_n`` is synchronized to ``tck`` and ``rst_n`` to ``clk``, both asserted
asynchronously. The clk side's synchronized reset is also brought into the tck
domain through a reset synchronizer of its own. The handshake (request toggle
with its pending and completion flags on the tck side, last taken toggle and
acknowledge toggle on the clk side, and the toggle synchronizers) is reset by
``rst_n`` only, on
both sides at the same instant, so both toggles restart from 0 and no command
is replayed or created. ``trst_n`` does not touch the handshake, so a command
issued before it is neither lost nor repeated.

The following table gives what each reset does to the TDR on its own.

=====================  =========================================================
Reset                  Effect on the TDR
=====================  =========================================================
``rst_n`` low          A command not yet performed is dropped, and an access
                       already requested on the register bus is withdrawn.
                       NOT_READY reads 1 and commands at Update-DR are dropped
                       with OVERRUN. A command taken at the edge at which the
                       reset is seen is dropped without OVERRUN. CORE_RESET is
                       set. The shift register, VALID, RDATA, ERROR and
                       OVERRUN are kept.
``rst_n`` high again   The tck side sees the clk side out of reset two or three
                       ``tck`` edges after the clk domain leaves reset. A
                       command taken from that edge on is performed once.
``trst_n`` low         The shift register, VALID, RDATA, ERROR and the sticky
                       bits are cleared, and Capture, Shift and Update are
                       ignored. A command whose issue edge has not yet come
                       is dropped. A command already issued stays pending, is
                       performed exactly once on the register bus, and its
                       acknowledge is taken normally, which loads RDATA and
                       ERROR and sets VALID.
``trst_n`` high again  The reset synchronizer releases at the second rising
                       edge of ``tck`` after ``trst_n`` rises, and the register
                       acts from the third. A command can be taken at that
                       edge when no earlier command is pending. A TAP
                       controller leaving Test-Logic-Reset needs at least
                       three edges to reach Capture-DR.
=====================  =========================================================

The command register has no reset. It is read by the clk side only after a
request toggle that was issued one edge after it was loaded.

Requests that meet
==================

The outcome of every pair of requests that can meet on one register or
resource in one cycle is given below.

============================================  ===================================================
Requests                                      Outcome
============================================  ===================================================
APB and TDR access in one cycle               APB first, TDR in the next cycle
FAIL_POP and FIFO pushes at one edge          both act; the pop frees no slot for that edge
START in a CTRL write that also sets MODE     start checked and run with the new MODE
START within two edges of a configuration     pending, acted on at ``w + 3`` with the check of the
write                                         new value
configuration write while a start is pending  refused with ``pslverr``, as while busy
configuration write at the start edge ``s``   refused with ``pslverr``: the start is pending
                                              until ``s``
START or por_start rise while pending         joins the pending start, one run starts
MODE written while a start is pending         MODE and TRANSPARENT taken, checked at ``s``
ABORT while a start is pending                held, acts at ``s + 1`` if the start is accepted
ABORT and a grant at the same edge            ABORT, counted as before the grant
CONTINUE while a start is pending             no effect
por_start rise and a configuration write at   with no start pending: the write takes effect
one edge                                      and the start acts at ``w + 3``
START while busy                              refused with BUSY, run undisturbed
ABORT and CONTINUE in one write while busy    ABORT
ABORT at the edge a pass would end            ABORT: release at ``x + Lg + 4``
functional request while the port is held     blocked, BLOCKED set, no test result changed
functional request before the grant           served, the master still owns the SRAM
grant and timeout at the same edge            grant
por_start rising while busy                   refused with BUSY
COUNT_CLEAR at the stage F edge of a failing  clear wins, the fail is not counted
read or at the edge after it
FAIL_POP with FIFO_COUNT 0 before the edge    the pop has no effect
and a record pushed at that edge
functional request blocked at the edge of a   the bit stays set
BLOCKED write that clears its bit
ABORT and a grant timeout at the same edge    ABORT, TIMEOUT stays 0, every enabled port of the
                                              group is UNTESTED
============================================  ===================================================

Integration with memory repair
==============================

The fail event pins feed a repair controller, such as the repair hosts of
the Astoria scan network, which loads the repair registers of the memories
outside this block. Two rules apply at the chip level.

1. The power-on test must start after the repair registers are loaded.
   Driving ``por_start`` from the scan network's ``repair_done`` is enough,
   because a rising edge of ``por_start`` starts the run (see Starting).
2. A repair register must never change while its memory is in functional use
   or held by a BIST run, from the edge at which ``hold_req`` rises to the
   release. A change during a run would move cells between two reads of the
   same address, and a change during functional use would corrupt data.

Unit interfaces
===============

This section fixes the signals between the units inside ``ast_mbist``. Names
ending in ``_is``, ``_ks`` and ``_fs`` are registers of stage I, K and F.

Issue stage bus
---------------

The sequencer, address generator and data generator drive one bus to every
collar and to the compare unit. All fields are registers loaded at the op's
stage I edge, except ``wdata_is`` and ``wmask_is``, which the data generator
derives combinationally from them.

==================  =====  ==========================================================
Signal              Width  Meaning
==================  =====  ==========================================================
op_valid_is         1      an op is in stage I
op_read_is          1      1 read, 0 write
op_ports_is         8      enabled ports of the current group
op_cls_is           2      bit class
op_pa_is            1      class A polarity
op_pb_is            1      class B polarity
op_bg_is            3      resolved background code, 0 to 4
op_inv_is           1      random inversion enabled
op_entry_is         4      order-file entry
op_index_is         3      op within the element
op_loop0_is         4      background loop counter
op_loop1_is         5      order loop counter
op_num_is           40     op number within the pass
addr_is             16     address, from the address generator
rnd_is              1      ``rnd(addr_is)``, from the data generator
wdata_is            72     write data, from the data generator
wmask_is            72     write bit enable (class A bits), from the data generator
==================  =====  ==========================================================

Sequencer and address generator
-------------------------------

``ast_addr_gen`` holds the address register ``addr_is``. The sequencer gives
the current group's geometry (rows, column mux log2, words, address width),
the next segment's order, direction and ``i`` at least one cycle before they
are used, and two strobes. ``ag_load`` makes ``addr_is`` take the first
address of the next segment at that edge. ``ag_step`` makes it advance to the
next address of the running element. ``ag_last`` is a register that is high
while ``addr_is`` holds the last address of its element.

Collar
------

Each ``ast_collar`` takes the issue bus, ``test_mode`` from the sequencer (a
register that is high from the grant edge to the release edge; the collar's
select flop follows it one edge later) and its port's pins. It returns its
aligned read data ``cap_data_cs`` (72 bits, bits at or above WIDTH are 0) and
a one-cycle ``blocked`` pulse for the register file. The group latency Lg of
the port's group is a parameter of the collar.

Compare, FIFO and sequencer
---------------------------

``ast_compare`` delays the issue tags to stage K by a tap selected by the
current group's Lg, recomputes the expected data with the same data function
as the data generator, and registers per-port failing bits and fail flags at
stage K. ``ast_fail_fifo`` takes them at stage F. It holds SKIP and RESUME,
returns a one-cycle ``stop_fs`` to the sequencer on the first record that
stops issue in the current mode, and a ``resume_valid`` flag. It also gives
the same decision combinationally as ``stop_hit`` for the records that log at
the coming edge, because the records of a pass's last op log at its release
edge, where a registered stop would come one edge late. The FIFO compares op
numbers with SKIP one stage early, on the op number of stage C, and registers
the result with stage K. The sequencer
gives it ``pass_start`` (clears the pass's RESUME and overflow block, and sets
SKIP to 0 for a new group or to RESUME for a rerun), ``resume_set`` with the
op number one above the last issued op (latched only if RESUME is not already
valid) and the run mode.

Register file and program check
-------------------------------

``ast_apb_regs`` decodes the register selects one cycle ahead, from the next
bus address, and splits the register file into three blocks.
``ast_reg_config`` holds every configuration register and the order file and
runs the program check, ``ast_prog_check``, as a two-stage pipeline on the
registered configuration. Stage 1 checks every entry on its own fields and
its neighbours and finds the program extent. Stage 2 applies the extent, the
loop bodies and the group limits and registers one error code per mode.
``ast_reg_command`` counts the edges until the check of the last
configuration write is complete, holds a pending start until then, and drives
the commands. ``ast_reg_readout`` multiplexes the read data. The sequencer
receives the configuration, the command pulses (start, abort, continue) and
the start error code for the MODE and TRANSPARENT values in force at the
start edge, and returns the status.
