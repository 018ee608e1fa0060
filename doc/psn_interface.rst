.. ===========================================================================
.. psn_interface.rst : Astoria-PSN datasheet and specification
.. ===========================================================================

####################################
Astoria-PSN interface specification
####################################

.. sectnum::

.. contents::
   :local:
   :depth: 1

Design
======

Astoria-PSN is a packetized scan network with memory repair. A tester
streams packets of W-bit words into the ingress pins. The words travel a
daisy chain of nodes and leave on the egress pins a fixed number of cycles
later, in order and without a gap being added or removed. Scan hosts take
scan-in, expected and care bits out of scan frames as the frames pass,
shift their cores' scan chains, compare the leaving bits on chip and put the
responses back into the frames. Repair hosts analyse fail events from a
memory BIST into spare rows and spare IOs, and drive the spare-select pins
of their memories. A fuse controller loads every repair register from a
fuse array after reset and programs new repair records.

The root is node 0 and sits at both ends of the chain. Nodes 1 to N follow
in chain order. Node identifiers are fixed by position, so the k-th node of
the configuration row has identifier k. Identifier 31 is broadcast.

The block has one clock, ``clk`` (96 MHz), and one active-low reset,
``rst_n``. There is no clock crossing. The cores' scan flops are clocked by
their own clock control, and the network drives enables only.

Configuration
=============

The include file ``ast_psn_cfg.vh`` holds the configuration rows, and the
top-level parameter ``CONFIG`` selects one. A row gives the word width W,
the node list in chain order, the fuse array size and the fuse read
latency. Each node is one descriptor, built by a constant function.

The following fields are given per node.

=============  ===============  ===================================================
Field          Range            Meaning
=============  ===============  ===================================================
KIND           scan, repair     node kind
CHAINS         1 to 32          scan chains of a scan host (CH)
WORDS          16 to 65,536     words of a repair host's memory
CMUX           1 to 32          column mux, a power of two
WIDTH          1 to 72          data bits per word
SPARE_ROWS     0 to 2           spare rows R
SPARE_COLS     0 to 2           spare IOs C, each replacing one data bit
=============  ===============  ===================================================

A repair host has R + C of at least 1. The following values are derived.

=============  ==========================================================
Value          Definition
=============  ==========================================================
ROW_W          ``max(1, ceil(log2(WORDS / CMUX)))``, bits of a row address
IO_W           ``max(1, ceil(log2(WIDTH)))``, bits of an IO index
RW             ``R * (1 + ROW_W) + C * (1 + IO_W)``, bits of the repair word
RWMAX          largest RW of the row's repair hosts, 1 in a row without one
NS, NR         scan hosts and repair hosts of the row
=============  ==========================================================

Scan hosts are numbered 0 to NS - 1 and repair hosts 0 to NR - 1, each in
chain order. These numbers select pins. A row is refused at elaboration
when it has more than 30 nodes, more than 8 scan hosts or more than 24
repair hosts, when W is not 8, 16 or 32, or when the fuse size is not a
multiple of 32 bits.

The rows are these.

======  ==========  ==  =====  ===========================================================
CONFIG  Name        W   Fuse   Nodes in chain order
======  ==========  ==  =====  ===========================================================
0       PROD        16  4,096  scan 16, 8, 8, 4 chains, then the 18 memories of the
                                memory BIST's clusters (table below); read latency 2
1       SMALL8      8   512    small row (table below); read latency 1
2       SMALL16     16  512    the same nodes; read latency 2
3       SMALL32     32  512    the same nodes; read latency 1
4       SYSTEM      16  1,024  scan 4 chains, then one repair host for each port of the
                                eight-port test geometry of the memory BIST; latency 2
5       CHAIN3      8   128    scan 2 chains, repair 16 x 4 (mux 1, R 1, C 1), scan 1
                                chain; read latency 1
6       OVERSIZE    16  1,024  8 scan hosts and 23 repair hosts, refused (31 nodes)
7       SCANONLY    16  256    scan 8 chains, scan 3 chains; read latency 1
8       LAYOUT      16  4,096  scan 16 chains, repair 16,384 x 64 (mux 16, R 2, C 2),
                                scan 4 chains, repair 16,384 x 64 (mux 16, R 2, C 2);
                                read latency 2
======  ==========  ==  =====  ===========================================================

LAYOUT keeps every unit kind of PROD at a quarter of its size for the
layout run, and SCANONLY has no repair host.

The repair hosts of PROD follow the memory BIST's production clusters.

========  ==============================  ====  =====  ==  ==
Nodes     Memory                          CMUX  WIDTH  R   C
========  ==============================  ====  =====  ==  ==
5 to 8    ADC capture, 16,384 words       16    64     2   2
9 to 16   FFT working, 4,096 words        8     72     1   2
17, 18    TCM, 32,768 words               16    39     2   1
19        TCM, 65,536 words               32    72     2   2
20, 21    DMA staging, 2,048 words        4     64     1   1
22        DMA staging, 1,536 words        4     32     1   1
========  ==============================  ====  =====  ==  ==

The small rows hold every pair (R, C) that a repair host can have, other
than (0, 0) and (2, 2) twice.

====  ======  ==  =====  ====  =====  ==  ==
Node  Kind    CH  WORDS  CMUX  WIDTH  R   C
====  ======  ==  =====  ====  =====  ==  ==
1     scan    3
2     repair      64     4     8      1   1
3     scan    5
4     repair      32     2     4      2   2
5     repair      16     1     6      0   2
6     repair      128    8     12     2   0
7     repair      64     2     9      1   2
8     repair      32     1     3      2   1
9     repair      16     2     5      0   1
10    repair      64     4     16     1   0
====  ======  ==  =====  ====  =====  ==  ==

The repair hosts of SYSTEM follow the memory BIST's eight test ports.

====  =====  ====  =====  ==  ==
Node  WORDS  CMUX  WIDTH  R   C
====  =====  ====  =====  ==  ==
2     64     4     72     1   1
3     64     4     9      2   0
4     32     2     16     0   2
5     48     4     24     1   2
6     48     4     33     2   1
7     48     4     72     2   2
8     16     1     8      1   0
9     16     1     40     0   1
====  =====  ====  =====  ==  ==

Ports
=====

The top module is ``ast_psn`` with one parameter, ``CONFIG``. Per-host buses
are flattened by host number. Scan host h uses bit ``h`` of a one-bit bus and
bits ``[h*32 +: 32]`` of a chain bus, of which chain c is bit ``h*32 + c``.
Repair host m uses bit ``m`` of ``fail_valid``, ``[m*16 +: 16]`` of
``fail_addr``, ``[m*72 +: 72]`` of ``fail_bits``, and for its spare i bit
``m*2 + i`` of an enable bus, ``[(m*2 + i)*16 +: 16]`` of ``rep_row_addr``
and ``[(m*2 + i)*7 +: 7]`` of ``rep_col_io``. A bus whose host count is 0 has
one bit per host anyway. Unused outputs are driven low and unused inputs are
ignored.

Every input is sampled at a rising edge of ``clk`` and every output is driven
from a register. Cycle k is the clock period that ends with rising edge k,
so a pin value "in cycle k" is the one sampled at edge k.

The following table lists the pins.

================  =====  ==============  ===========================================
Pin               Dir    Width           Description
================  =====  ==============  ===========================================
clk               in     1               clock, 96 MHz
rst_n             in     1               active-low reset, asynchronous assertion
in_valid          in     1               ingress word valid
in_data           in     W               ingress word
out_valid         out    1               egress word valid
out_data          out    W               egress word
repair_done       out    1               the last fuse load has ended
scan_en           out    max(NS,1)       scan enable of each core
scan_shift        out    max(NS,1)       one-cycle shift request
capture_en        out    max(NS,1)       one-cycle capture request
scan_in           out    32·max(NS,1)    chain inputs, valid with scan_shift
scan_out          in     32·max(NS,1)    chain outputs, the bits that leave
fail_valid        in     max(NR,1)       fail event valid
fail_addr         in     16·max(NR,1)    word address of the failing read
fail_bits         in     72·max(NR,1)    failing bits, 1 where the read failed
rep_row_en        out    2·max(NR,1)     spare row enable
rep_row_addr      out    32·max(NR,1)    spare row address
rep_col_en        out    2·max(NR,1)     spare IO enable
rep_col_io        out    14·max(NR,1)    data bit replaced by the spare IO
fuse_rd_en        out    1               fuse read request
fuse_rd_addr      out    FUSE_WA         fuse word address
fuse_rd_data      in     32              fuse word, RDLAT cycles after the request
fuse_pgm_en       out    1               fuse program pulse
fuse_pgm_addr     out    FUSE_BA         fuse bit address
================  =====  ==============  ===========================================

``FUSE_WA`` is ``ceil(log2(FUSE_BITS / 32))`` and ``FUSE_BA`` is
``ceil(log2(FUSE_BITS))``, each at least 1.

Clock and reset
===============

``rst_n`` is asserted asynchronously and released through the synchronizer
wrapper at the second rising edge of ``clk`` after it rises, so the third
edge is the first at which the block acts. While the block is in reset,
every register takes its reset value, ``out_valid``, ``repair_done``,
``scan_en``, ``scan_shift``, ``capture_en`` and ``fuse_pgm_en`` are low, the
repair pins are low and no ingress word is accepted. Words in flight are
lost. A fuse program pulse ends at once, because ``fuse_pgm_en`` is reset
asynchronously.

The fuse load starts in the first cycle out of reset. Until it ends, every
ingress word is dropped and flagged (section Errors). The ingress then
searches for a SYNC header, so a tester stream after a reset must begin with
SYNC and should wait for ``repair_done``. A reset in the middle of a packet
has the same effect.

Words and latency
=================

An ingress word is accepted when ``in_valid`` is high and no fuse load runs.
There is no backpressure. A gap (``in_valid`` low) may fall anywhere,
between or inside packets and frames.

A word accepted in cycle k appears on the egress pins, with ``out_valid``
high, in cycle ``k + N + 3``. Its data is changed only where a node or the
root inserts read data or scan responses. Words that the fuse controller
injects also leave on the egress pins. No word is added, removed or
duplicated, and no bubble is inserted. The same word is at the input of node
j in cycle ``k + 1 + j`` and is decoded by the root in cycle ``k + 1``.

Packets
=======

A packet is a 32-bit header followed by its payload. The header and every
32-bit register value are sent as 32/W words, least significant word first.
The header fields are these.

=====  ========  =========================================================
Bits   Field     Meaning
=====  ========  =========================================================
3:0    OPCODE    operation
8:4    NODE      target identifier, 0 the root, 31 broadcast
13:9   INDEX     first register, or SCAN flags
23:14  LENGTH    registers, frames or words, by opcode
31:24  CRC       CRC-8 of bits 23:0
=====  ========  =========================================================

The CRC is the remainder of bits 23:0, taken as a polynomial with bit 0 as
the coefficient of x^0 and multiplied by x^8, divided by
x^8 + x^2 + x + 1. It is CRC-8 with polynomial 0x07, initial value 0, no
reflection and no final inversion, over the 24 bits sent most significant
bit first. For example, REG_WRITE to node 1, index 0, length 1 is
``0x2C004011``.

The opcodes are these.

======  =========  ==================  ==========================================
Code    Name       Payload             Effect
======  =========  ==================  ==========================================
0x1     REG_WRITE  LENGTH registers    writes registers INDEX to INDEX+LENGTH-1
0x2     REG_READ   LENGTH registers    the node replaces the payload with the
                                       values of those registers
0x3     SCAN       LENGTH frames       scan frames of P words each
0xA     SYNC       none                none; the whole header must be
                                       ``0xF8A96BFA``
======  =========  ==================  ==========================================

A register packet with INDEX + LENGTH above 32 is a length error. LENGTH 0
gives a packet without payload. SCAN ignores NODE, and INDEX bit 0 set
restarts the pattern at the packet's first frame. A SCAN packet with LENGTH
0 takes P, L and C into use but does not restart the pattern, whatever INDEX
bit 0.

Decoding
--------

The root assembles each header from 32/W accepted words and checks it in
the cycle its last word is decoded. Payload words follow. Register accesses
to the root are served there, in stream order (section Root registers).
Register packets for a node pass to the chain, and the node finds its words
by their sideband.

After reset, after a CRC error and at the start and the end of every fuse
load, the root searches the stream for the SYNC header. Ingress words are
dropped only while a load runs, so the search that follows a dropped word is
the one that starts when the load ends. A search entered at a load edge
starts with the word accepted in that cycle. The root compares the last
32/W accepted words with ``0xF8A96BFA`` at every word, whatever the
decoder's state, including words accepted before the search began and
injected words, so the search is aligned to words, not to packets. The
header after the SYNC is decoded normally. Words passed during the search,
and the words of the SYNC header that ends it, are marked discarded and
still leave on the egress pins.

Register framing
----------------

A register value occupies 32/W consecutive payload words. A write takes
effect at the edge that ends the cycle in which its last word is at the
target, so no register ever holds a half-written value. A read takes a
snapshot in the cycle in which its first word is at the target and puts it
into all 32/W words. A repair word spans two registers (LO and HI): the LO
write is held and the whole word takes effect with the HI write.

A broadcast write reaches every host. Scan host registers have indices 0 to
15 and repair host registers 16 to 31, so a host ignores a broadcast write
to the other kind's range, without a flag. The root is not part of a
broadcast. A read of an unimplemented register returns 0. A write to a
read-only or unimplemented register is ignored and sets the target's
WRITE_ERR bit.

Errors
======

Every error of the network sets a sticky bit of ROOT_STATUS (section Root
registers). The following table lists them.

================  ============================================  ====================================
Bit               Case                                          Effect
================  ============================================  ====================================
CRC_ERR           header CRC does not match                     payload unknown, SYNC search
OPCODE_ERR        unknown opcode, or SYNC opcode with another   LENGTH words discarded
                  header value
BCAST_READ_ERR    REG_READ to node 31                           LENGTH·32/W words discarded
LENGTH_ERR        register packet with INDEX + LENGTH > 32      LENGTH·32/W words discarded
ABSENT_ERR        register packet for node N+1 to 30            payload passes unchanged, discarded
DROP_ERR          ingress word during a fuse load               word dropped, SYNC search at the end
                                                                of the load
FORMAT_ERR        FRAME write out of range                      FRAME unchanged
WRITE_ERR         write to a read-only or unimplemented root    ignored
                  register
================  ============================================  ====================================

A register header is checked for BCAST_READ_ERR, then LENGTH_ERR, then
ABSENT_ERR, and only the first error found is flagged. Discarded words pass
to the egress pins unchanged. Errors found by a host (a write to a
read-only register, a field beyond the frame, a shift inside the capture
sequence, a refused command) set bits in that host's own status.

Sideband
========

Every word travels with a sideband that the root computes and every node
registers with the word. Nodes never parse headers. The sideband is defined
in ``ast_psn_defs.vh``. Its fields are these.

==========  =====  ============================================================
Field       Bits   Meaning
==========  =====  ============================================================
KIND        2      0 header, 1 discarded, 2 register payload, 3 scan frame word
ID          5      register payload: target identifier
REG         5      register payload: register index
POS         2      register payload: place of the word in the register, 0 first
WRITE       1      register payload: 1 for a write, 0 for a read
FWORD       6      scan frame word: index of the word in its frame
FEND        1      scan frame word: last word of the frame
CAPT        1      scan frame word: capture frame, 0 for a shift frame
LSHIFT      1      scan frame word: last shift frame of its pattern
FUSE        1      word injected by the fuse controller
==========  =====  ============================================================

Fields that do not apply to a word's KIND are 0. FUSE is set on every
injected word, whatever its KIND, and in a cycle without a word every field
is 0.

Root registers
==============

The root serves registers 0 to 15 of node 0 itself and registers 16 to 31
through the fuse controller. Every access is served when its word is decoded
(cycle ``k + 1`` for a word accepted in cycle k). A status read followed by
a write-1-to-clear therefore reads the bits as they were, with or without
gaps between the packets. The following table gives the registers.

======  ============  ======  ============  =================================================
Index   Name          Access  Reset         Description
======  ============  ======  ============  =================================================
0       ROOT_ID       RO      see below     identification
1       ROOT_STATUS   W1C     0x00000000    sticky error bits
2       FRAME         RW      0x00010201    frame format
16      FUSE_CMD      WO      0x00000000    fuse commands, reads 0
17      FUSE_STATUS   mixed   0x00000000    fuse status
18      FUSE_PULSE    RW      0x00000064    program pulse width in cycles
19      FUSE_NODE     RW      0x00000000    record to program, node identifier
20      FUSE_REC_LO   RW      0x00000000    record to program, repair word bits 31:0
21      FUSE_REC_HI   RW      0x00000000    record to program, repair word bits 63:32
22      FUSE_END      RO      see below     end of the record list and slot count
23      FUSE_SLOT     RO      0x00000000    slot used by the last PROGRAM
======  ============  ======  ============  =================================================

ROOT_ID holds N in bits 4:0, NS in bits 11:8, W in bits 21:16 and the tag
0xA5 in bits 31:24.

ROOT_STATUS holds CRC_ERR (bit 0), OPCODE_ERR (1), BCAST_READ_ERR (2),
LENGTH_ERR (3), ABSENT_ERR (4), DROP_ERR (5), FORMAT_ERR (6) and WRITE_ERR
(7). Writing 1 clears a bit. An error set in the cycle of the clearing write
wins, so the bit stays set.

FRAME holds P in bits 6:0 (1 to 64), C in bits 12:8 (2 to 16) and L in
bits 31:16 (1 to 65,535). A write with any field out of range is refused
whole and sets FORMAT_ERR. Bits 7 and 15:13 are not stored, read 0 and never
cause a refusal. The value is taken into use at the next SCAN header.
Indices 3 to 15 read 0, a write to them or to ROOT_ID sets WRITE_ERR, and
ROOT_STATUS bits 31:8 read 0.

Scan frames
===========

A SCAN packet carries LENGTH frames of P words. The root counts frames
across SCAN packets. A pattern is L shift frames followed by C capture
frames. The frames of a pattern are numbered f from 0. A frame is a capture
frame when f ≥ L and the last shift frame when f = L - 1, and the count
restarts at 0 after a frame with f ≥ L + C - 1 and at the first frame of a
SCAN packet with INDEX bit 0 set. A SCAN header that lowers L or C below the
frame already reached therefore ends the pattern at the next frame end. The
root labels every word of a frame with FWORD, FEND, CAPT and LSHIFT. Frame bit b is
bit ``b mod W`` of frame word ``b / W``.

Each scan host owns a field of the frame, starting at frame bit OFFSET. In
unload mode the field holds CH scan-in bits. In compare mode it holds 3·CH
bits: scan-in bits, then expected bits, then care bits, chain 0 lowest in
each group. A field may straddle words.

Shift
-----

When the last word of a shift frame is at the host's input in cycle t, the
host drives ``scan_in`` with the field's scan-in bits and ``scan_shift``
high in cycle t + 1. The core shifts at edge t + 1, and the host samples
``scan_out`` at that edge. These are the leaving bits. There is one shift
per shift frame. A host that is disabled takes no bits, does not shift and
passes every frame word unchanged. A shift frame whose field ends beyond
frame bit P·W - 1 does not shift and sets FIELD_ERR at edge t, and one that
ends inside the capture sequence sets CAPTURE_ERR at edge t, so one frame
can set both. Capture frames set neither. A shift is taken in the mode in
effect when its frame ends. ``scan_in`` holds its last value between shifts,
and chains at and above CH are driven low and ignored.

Response
--------

The response of a shift is the leaving bits in unload mode and one fail bit
per chain, ``(leaving XOR expected) AND care``, in compare mode. The
response of the shift of frame f replaces the first CH bits of the host's
field in frame f + 2, at the offset in effect when frame f + 2 passes.
Frames are counted as they pass the host, shift and capture frames alike,
across patterns and packets, and also while the host is disabled. A frame
whose frame f - 2 did not shift carries zeros there. A field that ends
beyond the frame still receives the response in the part of its first CH bits
that lies inside the frame. The rest of the field and the frame pass
unchanged. A
tester therefore sends two frames after the last pattern to collect its
last responses.

In compare mode a failing shift (any fail bit set) sets FAIL, increments the
saturating FAIL_COUNT and, for the first failing shift after CLEAR, records
the shift's number in FIRST_SHIFT and its fail bits in FIRST_MASK. Shifts are
numbered from 0 after CLEAR, and FIRST_SHIFT is the value of SH_SHIFTS before
the failing shift. SH_SHIFTS counts shifts in both modes and saturates at
2^32 - 1. These registers reflect a shift from cycle t + 3 on. A CLEAR counts
only the shifts whose frames the stream sends after it, so a shift whose
result is due at the edge of the CLEAR is not counted.

Capture sequence
----------------

Each scan host times its core's capture from its own SH_CAPTURE register,
with settle time S and pulse wait Q. After the shift of a last shift frame
at edge t + 1, the sequence takes ``T = 2·S + Q + 1`` cycles, t + 2 to
t + 1 + T, and BUSY is 1 in those cycles. The sequence starts only when the
last shift frame shifted.

===========================  ==========================  ==============================
Cycles                       Phase                       Pins
===========================  ==========================  ==============================
t + 2 to t + 1 + S           settle                      scan_en low
t + 2 + S                    capture                     scan_en low, capture_en high
t + 3 + S to t + 2 + S + Q   wait for the core's pulses  scan_en low
t + 3 + S + Q to t + 1 + T   settle                      scan_en high
===========================  ==========================  ==============================

A shift frame whose last word reaches the host in a cycle before t + 1 + T
sets CAPTURE_ERR and does not shift. The tester must therefore send at
least ``(C + 1)·P ≥ T + 1`` words between the last shift frame's end and
the next one's, which ``C·P ≥ T`` guarantees. Gaps only lengthen frames.
``scan_en`` is low in the settle, capture and wait phases of the first table
rows and while the host is disabled, and high otherwise, including the final
settle. It follows ENABLE from the cycle after the SH_CTRL write takes
effect. Disabling a host ends its sequence, and a sequence ended this way
sets no CAPTURE_ERR. After enabling a host the tester
waits S cycles before the first shift frame ends.

A sequence keeps the S and Q that SH_CAPTURE holds in cycle t + 1, its
shift cycle, for all its phases and for BUSY and CAPTURE_ERR. A write that
takes effect at edge t + 1 or later reads back at once but acts from the
next sequence, so the pins never show a sequence of neither value.

Scan host registers
===================

The following table gives the scan host registers.

======  ==============  ======  ============  ===============================================
Index   Name            Access  Reset         Description
======  ==============  ======  ============  ===============================================
0       SH_ID           RO      see below     identification
1       SH_CTRL         RW      0x00000000    bit 0 ENABLE, bit 1 COMPARE (unload when 0)
2       SH_OFFSET       RW      0x00000000    bits 10:0, field offset in the frame
3       SH_CAPTURE      RW      0x00000402    S in bits 7:0, Q in bits 15:8
4       SH_CMD          WO      0x00000000    bit 0 CLEAR, reads 0
5       SH_STATUS       RO      0x00000000    see below
6       SH_SHIFTS       RO      0x00000000    shifts since CLEAR, saturating
7       SH_FAIL_COUNT   RO      0x00000000    failing shifts, bits 15:0, saturating
8       SH_FIRST_SHIFT  RO      0x00000000    number of the first failing shift
9       SH_FIRST_MASK   RO      0x00000000    fail bits of the first failing shift
======  ==============  ======  ============  ===============================================

SH_ID holds CH in bits 5:0, kind 1 in bits 23:20 and the tag 0xA5 in bits
31:24. SH_STATUS holds FAIL (bit 0), CAPTURE_ERR (1), FIELD_ERR (2),
WRITE_ERR (3), CMD_ERR (4) and BUSY (5, the capture sequence runs). CLEAR
zeroes SH_SHIFTS, SH_FAIL_COUNT, SH_FIRST_SHIFT, SH_FIRST_MASK and bits 0 to
4 of SH_STATUS. A SH_CMD write with another bit set sets CMD_ERR and does
nothing else. Writes to SH_CTRL and SH_OFFSET during a pattern act at once.
Bits outside the fields of a read-write register are ignored when written
and read 0. A broadcast write to an index from 0 to 15 that a scan host
cannot take sets its WRITE_ERR.

Repair hosts
============

A repair host holds a repair register that drives its memory's spare-select
pins, a load register for the fuse controller, and a redundancy analyzer.
Spare cells are assumed good.

Repair word
-----------

A repair word has RW bits, laid out from bit 0: for each spare row i from 0
an enable bit and ROW_W bits of row address, then for each spare IO i from 0
an enable bit and IO_W bits of IO index. Bits RW and above are 0 and are
ignored when written. The row of a word address is address bits
``log2(CMUX)`` to ``log2(CMUX) + ROW_W - 1``, and higher address bits are
ignored. A LO half written alone is held until the HI write, and the held
value is the last LO write since reset (0 after reset). RH_REP and RH_LOAD
each hold their own LO value. RH_REP_LO and RH_LOAD_LO read the register,
not the held value.

Spare row i drives ``rep_row_en`` and ``rep_row_addr``, spare IO i drives
``rep_col_en`` and ``rep_col_io``, and a disabled spare drives zeros. The
pins are registers that change at the same edge as the repair register.

Fail events
-----------

A fail event in cycle d (``fail_valid`` high) is taken when ENABLE is 1 in
cycle d. It is registered at edge d, its lowest failing bits are found at
edge d + 1 and it is analysed at edge d + 2. Bits of ``fail_bits`` at or
above WIDTH are ignored, and an event without a failing bit is counted and
changes nothing else. Status, count and solution in cycle c reflect exactly
the events taken up to cycle c - 4. A source may report one address more
than once (the memory BIST reports every failing read of every pass), and a
repeated fail on a covered cell changes nothing.

Analyzer
--------

The analyzer has one sub-analyzer per distinct order of R row tokens and C
IO tokens, numbered by the orders sorted lexicographically with a row token
before an IO token. For R = C = 2 these are rrcc, rcrc, rccr, crrc, crcr
and ccrr, numbered 0 to 5. Each sub-analyzer holds its allocated spare rows
and IOs, a token position and a failed bit.

For a failing word whose row is not allocated, a sub-analyzer takes the
failing bits not covered by an allocated IO, lowest first. For each it takes
the next token at or after its position whose kind still has a free spare,
and moves its position past it. A row token allocates the word's row in the
lowest free row slot and covers the rest of the word. An IO token allocates
that bit in the lowest free IO slot. When no token is left, the
sub-analyzer fails. A whole word is decided in one cycle, so a fail on every
cycle is analysed at full rate.

The solution is the surviving sub-analyzer with the fewest enabled spares,
then the lowest number, as a repair word in which an unused spare is a zero
field and the spares loaded at CLEAR keep their slots. The analysis is
unrepairable when every sub-analyzer has failed. While it is unrepairable,
RH_SOL_LO, RH_SOL_HI and the used-spare fields of RH_STATUS read 0. Enabled
spares of the repair register load at CLEAR as allocated even when two rows
share an address or an IO index is WIDTH or more.

Commands
--------

RH_CMD holds the commands. A write of 0 does nothing. A write with more than
one bit set, or with any of bits 31:4 set, sets CMD_ERR and does nothing
else. A command acts at the edge e at which its write takes
effect.

==========  ===  ==========================================================
Command     Bit  Effect
==========  ===  ==========================================================
CLEAR       0    every sub-analyzer restarts with the spares enabled in the
                 repair register as allocated, at position 0, not failed;
                 the event count and CMD_ERR, TRANSFER_ERR and WRITE_ERR
                 clear
TRANSFER    1    copies the solution into the repair register; refused and
                 TRANSFER_ERR set when unrepairable
LOAD_CLEAR  2    zeroes the load register
APPLY       3    copies the load register into the repair register
==========  ===  ==========================================================

A command and a fail event that meet are ordered as follows. An event in
cycle e is analysed after a CLEAR at edge e and is counted. The events taken
in cycles e - 2 and e - 1, still in the pipeline at edge e, are discarded by
that CLEAR and not counted. From cycle e + 1 status and solution show the
cleared analysis, whose solution is the repair register with its disabled
fields zeroed. TRANSFER at edge e copies the solution of the events taken up
to cycle e - 4. A write of ENABLE at edge e acts on events from cycle e + 1.

Repair host registers
---------------------

The following table gives the repair host registers.

======  ===========  ======  ============  ============================================
Index   Name         Access  Reset         Description
======  ===========  ======  ============  ============================================
16      RH_ID        RO      see below     identification
17      RH_CTRL      RW      0x00000000    bit 0 ENABLE
18      RH_CMD       WO      0x00000000    commands, reads 0
19      RH_STATUS    RO      0x00000003    see below
20      RH_SOL_LO    RO      0x00000000    solution, bits 31:0
21      RH_SOL_HI    RO      0x00000000    solution, bits 63:32
22      RH_REP_LO    RW      0x00000000    repair register, bits 31:0
23      RH_REP_HI    RW      0x00000000    repair register, bits 63:32
24      RH_LOAD_LO   RW      0x00000000    load register, bits 31:0
25      RH_LOAD_HI   RW      0x00000000    load register, bits 63:32
======  ===========  ======  ============  ============================================

RH_ID holds R in bits 1:0, C in bits 3:2, ROW_W in bits 8:4, IO_W in bits
11:9, WIDTH in bits 18:12, kind 2 in bits 23:20 and the tag 0xA5 in bits
31:24. RH_STATUS holds CLEAN (bit 0, no failing bit since CLEAR),
REPAIRABLE (1), UNREPAIRABLE (2), ANALYZING (3, ENABLE is 1), TRANSFER_ERR
(4), WRITE_ERR (5), CMD_ERR (6), the solution's rows used in bits 9:8, its
IOs used in bits 11:10, and the saturating event count in bits 31:16.
REPAIRABLE and UNREPAIRABLE are complements. RH_CTRL keeps bit 0 only. A
write to index 16, 19, 20, 21 or 26 to 31 sets WRITE_ERR, and so does a
write to an index from 0 to 15 that is not a broadcast.

Fuses
=====

Records
-------

The fuse array holds repair records in slots of ``S = 7 + RWMAX`` bits,
packed from fuse bit 0. There are ``floor(FUSE_BITS / S)`` slots. Fuse bit b
is bit ``b mod 32`` of fuse word ``b / 32``. Unprogrammed fuses read 0.

=================  ==================================================
Slot bits          Field
=================  ==================================================
0                  valid
1                  parity, the XOR of the node and repair word bits
2 to 6             node identifier
7 to 6 + RWMAX     repair word
=================  ==================================================

An all-zero slot is blank and ends the list. A slot that is not blank but
has valid 0 is interrupted. A later record for a node overrides an earlier
one.

Load
----

The controller loads after every reset and on RELOAD. It reads the fuse
words in order and unpacks slots until the first blank slot or the last
slot. It injects this packet stream into the root in place of the ingress
pins:

1. SYNC;
2. a broadcast REG_WRITE of RH_CMD with LOAD_CLEAR;
3. for each valid slot with good parity naming a repair host, a REG_WRITE to
   that node of RH_LOAD_LO and RH_LOAD_HI (LENGTH 2) with its repair word;
4. a broadcast REG_WRITE of RH_CMD with APPLY.

Each skipped slot sets one flag: a slot that is not blank with valid 0 sets
INTERRUPTED, a valid slot with bad parity sets PARITY_ERR, and otherwise a
slot naming a node that is not a repair host (0, 31, N + 1 to 30 or a scan
host) sets NODE_ERR. A record carries the slot's RWMAX-bit repair word with
zeros above it.

``load_active`` is high during reset and from the first cycle of a load
until the cycle in which ``repair_done`` rises. For a load that starts in
cycle f and takes L cycles, ingress words are dropped up to cycle f + L - 1
and accepted from cycle f + L, in which ``repair_done`` is 1.
``repair_done`` rises in the cycle in which the last word of the APPLY
packet is on ``out_data``. The first injected word comes in the second
cycle of the load, and gaps in the injected stream occur only while the next
slot is read. Each repair register therefore changes once per load, to its
last record. The end of the list is the first blank slot, or the slot count
when there is none.

A load takes at most ``(RDLAT + 1)·FUSE_WORDS + (5 + 3·SLOTS)·32/W + N + 32``
cycles from its first cycle to ``repair_done``. With WPR = 32/W and K = 1
when S is above 32 (else 0), the design takes exactly
``max(7 + RDLAT + K, 3·WPR + 1) + 2·WPR + N + 2`` cycles on a blank array and
``max(6 + RDLAT + K, 3·WPR + 1) + (3·R + 2)·WPR + N + 2`` cycles for R
records with none skipped. The following table gives the load times after
a reset measured by the top-level tests, which print every such load
(``make test``). Rows whose full array no test loads are left blank there.

======  =====  ===================  =====
CONFIG  Blank  Every slot a record  Bound
======  =====  ===================  =====
0       38     559 (87 records)     970
1       33     297 (22 records)     358
2       25                          232
3       22                          145
4       25                          333
5       26     122 (8 records)      159
7       16                          252
======  =====  ===================  =====

BUSY reads 1 from the first cycle of a load to the cycle before
``repair_done`` rises. A load that takes L cycles from its first cycle f
therefore has BUSY in cycles f to f + L - 1, and ``repair_done`` and LOADED
are 1 from cycle f + L. The first cycle is the first cycle out of reset, or
e + 1 for a RELOAD written at edge e, where ``repair_done`` and LOADED fall
at edge e.

Program
-------

PROGRAM writes the record held in FUSE_NODE and FUSE_REC into the first
blank slot at or after the end of the list. The controller reads a slot to
check that it is blank and moves on to the next one when it is not. When no
blank slot is left, FULL is set and nothing is blown. Otherwise it blows the
record's 1 bits one at a time in ascending order, the valid bit last, reads
the slot back and sets VERIFY_FAIL when it differs. FUSE_SLOT takes the
slot's number and DONE is set, with or without VERIFY_FAIL. The end of the
list moves past the slot, except when the read-back finds it still blank.
The end then stays at that slot, which the next PROGRAM finds blank and
uses, because a load stops at the first blank slot and would never reach a
record programmed behind it. A program never changes a repair register,
and RELOAD applies the new record.

PROGRAM starts in the cycle after its write and takes FUSE_NODE, FUSE_REC
and FUSE_PULSE then. It is not refused for a node that is not a repair
host. Each 1 bit takes FUSE_PULSE + 3 cycles (address, setup, pulse and
hold) and each 0 bit one cycle. The end of the list moves past every slot
that the blank check steps over, so after FULL it equals the slot count.
With the end at the slot count, FULL is set at once without a read. FULL
sets neither DONE nor FUSE_SLOT. A reset before the first bit of a record
is blown leaves the slot blank.

The timing of a PROGRAM whose write takes effect at edge e is given in the
following symbols.

======  ===================================================================
Symbol  Meaning
======  ===================================================================
E       end of the list when PROGRAM starts
k       non-blank slots that the blank check steps over, so the record
        goes into slot E + k
w(i)    fuse words that slot i lies in,
        ``floor((i·S + S - 1) / 32) - floor(i·S / 32) + 1``
n(j)    fuse words from the word of the first bit of slot E to the word of
        the last bit of slot E + j
B       bits blown, the 1 bits of parity, node and repair word plus the
        valid bit
P       FUSE_PULSE
======  ===================================================================

The blank check reads slot E + j in cycle
``c(j) = e + 5 + RDLAT + max(n(0) + j, n(j))``. Slot E is therefore read
in cycle e + 5 + RDLAT + w(E), and each further slot one cycle later, or
as many cycles later as it adds fuse words when that is more. The record
is blown in cycles c(k) + 1 to c(k) + S + B·(P + 2), and the read-back
reads the slot in cycle ``C = c(k) + S + B·(P + 2) + 4 + RDLAT + w(E + k)``.
BUSY reads 1 in cycles e + 1 to C. DONE, VERIFY_FAIL, FUSE_SLOT and the
end of the list (unless the slot reads back blank) change at edge C.
Without a step this gives
``C = e + 9 + 2·RDLAT + 2·w(E) + S + B·(P + 2)``.

The end of the list becomes E + j + 1 at edge c(j) for each slot that the
check steps over. When it steps over the last slot, in cycle
c(SLOTS - 1 - E), FULL is set and the end becomes the slot count at that
edge, and BUSY reads 1 in cycles e + 1 to c(SLOTS - 1 - E). With the end at
the slot count, FULL is set at edge e + 1 and BUSY reads 1 in cycle e + 1
only.

The formula for c(j) holds in every row for j up to 2, and beyond that as
long as no read is held back. The check and the read-back request the fuse
words in order, one per cycle, the check from cycle e + 3 and the read-back
from the second cycle after the last hold. The read-back requests the words
of slot E + k and may go on requesting the following fuse words in order up
to cycle C, never past the last. A slot is read at least three cycles after
the word of its last bit is returned and at least one cycle after the
previous slot. No word is requested in cycle r when the bits of
the words requested before r, counted from the first bit of the first slot
read, exceed ``S - 1 + 32·(RDLAT + 1)`` plus S for each slot read in
cycles up to and including r. This holds back some reads on a longer run of
non-blank slots.

A RELOAD or PROGRAM written in a cycle in which BUSY reads 1 is refused and
sets REFUSED. A FUSE_CMD write with both bits set is refused too. A reset
ends a pulse at once and leaves an interrupted slot, which later loads skip
and later programs step over.

Fuse registers
--------------

FUSE_CMD holds RELOAD (bit 0) and PROGRAM (bit 1). FUSE_STATUS holds BUSY
(bit 0, RO, 1 while a load or PROGRAM runs, in the cycles given in
subsections Load and Program), LOADED (1, RO, equal to ``repair_done``) and
these sticky bits, cleared by writing 1: DONE (2), VERIFY_FAIL (3), FULL
(4), REFUSED (5), INTERRUPTED (6), PARITY_ERR (7), NODE_ERR (8) and
WRITE_ERR (9). Bits 23:16 count the records injected since the last load
started, overridden records included, and saturate at 255. FUSE_PULSE holds
the pulse width in bits 15:0, and a write of 0 is refused and sets
WRITE_ERR. FUSE_END holds the end of the list in bits 15:0 and the slot
count in bits 31:16. FUSE_NODE holds bits 4:0, FUSE_REC_LO and FUSE_REC_HI
hold the RWMAX bits of a slot's repair word, other bits read 0, and
FUSE_CMD bits 31:2 are ignored. A write to FUSE_END, FUSE_SLOT or an index
from 24 to 31 is ignored and sets WRITE_ERR of FUSE_STATUS. Writes to its read-only bits are ignored without a flag, and
a sticky bit set in the cycle of its clearing write stays set.

Fuse port timing
----------------

A read request in cycle t (``fuse_rd_en`` high, ``fuse_rd_addr``) returns
its word on ``fuse_rd_data`` in cycle ``t + RDLAT``, where RDLAT is the row's
read latency of 1 or 2. A request may be made every cycle.

A program pulse blows the bit at ``fuse_pgm_addr``. The address is stable
from at least one cycle before ``fuse_pgm_en`` rises to at least one cycle
after it falls, ``fuse_pgm_en`` is high for exactly FUSE_PULSE cycles, and
``fuse_rd_en`` is low from the first cycle of that setup to the last cycle
of that hold.

Integration rules
=================

* A repair register must not change while its memory is in functional use or
  held by a BIST run. TRANSFER, APPLY, a repair register write and RELOAD are
  issued only when that holds.
* The memory BIST's power-on start follows ``repair_done``. Driving its
  ``por_start`` from ``repair_done`` is enough, because a rising edge starts
  it.
* A fail event source drives at most one event per cycle per repair host,
  in ``clk``. The memory BIST's fail event of a port lasts one cycle and
  reports every failing read of every pass, reruns included, so a repair
  host sees repeated events for one address.
* A tester stream begins with SYNC, waits for ``repair_done`` after a reset
  or RELOAD, and sends two frames after its last pattern.
* A core shifts all its chains at a rising edge of ``clk`` with
  ``scan_shift`` high, captures when its clock control has given its pulses
  after ``capture_en``, and keeps ``scan_out`` stable between shifts.

Unit interfaces
===============

The top instantiates the reset synchronizer, the ingress, the root
registers, the fuse controller, one ``ast_psn_node`` per node in chain order
and the egress. A node registers the word and its sideband, matches its
identifier, frames registers for its host and instantiates its host by KIND
(``ast_psn_scan_host`` or ``ast_psn_repair_host``). The root registers, the
fuse controller and every host are reached through the same register
interface, driven in the cycle in which the word is at the target.

============  =====  ===========================================================
Signal        Width  Meaning
============  =====  ===========================================================
reg_wr        1      a register write takes effect at the end of this cycle
reg_bcast     1      the write is a broadcast (identifier 31)
reg_rd        1      first word of a register read, take the snapshot
reg_idx       5      register index
reg_wdata     32     value written, with reg_wr
reg_rdata     32     value of register reg_idx in this cycle, from the target
============  =====  ===========================================================

The root registers serve indices 0 to 15 of node 0 and the fuse controller
indices 16 to 31. A host ignores a broadcast write outside its own index
range without a flag and flags any other write it cannot take. The scan host
and the fuse controller have no side effect on a read, so they do not use
``reg_rd``. A scan node contains the field unit ``ast_psn_field``, and the
node has a second parameter, ``FAIL_COUNT_W``, the width of SH_FAIL_COUNT
(16, smaller only in unit tests).

The node's ports are these, with parameters ``NODE_ID``, ``DESC`` (the
node's descriptor) and ``W``.

================  =====  =====  ================================================
Port              Dir    Width  Description
================  =====  =====  ================================================
clk, rst_n        in     1      clock and synchronized reset
in_valid          in     1      word valid from the previous stage
in_data           in     W      word from the previous stage
in_sb             in     25     sideband from the previous stage
out_valid         out    1      registered word valid
out_data          out    W      registered word, with inserted data
out_sb            out    25     registered sideband
scan_en           out    1      scan host pins, low for a repair host
scan_shift        out    1
capture_en        out    1
scan_in           out    32
scan_out          in     32
fail_valid        in     1      repair host pins, unused for a scan host
fail_addr         in     16
fail_bits         in     72
rep_row_en        out    2
rep_row_addr      out    32
rep_col_en        out    2
rep_col_io        out    14
================  =====  =====  ================================================

The root registers give the ingress ``frame_last_word`` (P - 1),
``frame_shift_last`` (L - 1) and ``frame_pattern_last`` (L + C - 1), which
are registers updated when FRAME is written, and take one-cycle error pulses
from the ingress (``err_crc``, ``err_opcode``, ``err_bcast_read``,
``err_length``, ``err_absent`` and ``err_drop``), set in ROOT_STATUS at the
end of that cycle. Indices 16 to 31 pass to the fuse controller with
``reg_wr`` and ``reg_rd`` gated by bit 4 of ``reg_idx``.

``ast_psn_repair_host`` has parameters ``NODE_ID`` and ``DESC``, the
register interface as a target (``reg_rdata`` an output) and the repair
host pins of the node.

``ast_psn_fuse`` has the parameter ``CONFIG``, the register interface as a
target, the fuse pins, ``repair_done`` and the injection port:
``load_active`` (a load runs and the pins are not accepted), ``inj_valid``
and ``inj_data`` (W bits). An injected word in cycle k takes the place of
the pins at the ingress register, so it is on the egress pins in cycle
``k + N + 3``. ``inj_valid`` is low in the first cycle in which
``load_active`` is high, and ``load_active`` is the complement of
``repair_done``. The ingress enters the SYNC search in the first cycle in
which ``load_active`` is high and in the first cycle after it falls.
