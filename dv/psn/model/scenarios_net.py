# ============================================================================
# scenarios_net.py : top-level scenarios of the network, registers and scan
# ============================================================================
from psnmodel import packets as pk
from psnmodel.scenario import PatternBuilder, ScenarioError, scan_host_setup

MASK32 = 0xFFFFFFFF


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
def read_root(s):
    s.reg_read(0, 0, 16)
    s.reg_read(0, 16, 16)


def read_node(s, node):
    s.reg_read(node, 0, 16)
    s.reg_read(node, 16, 16)


def read_status(s):
    s.reg_read(0, pk.R_ROOT_STATUS, 1)


def clear_status(s):
    s.reg_write(0, pk.R_ROOT_STATUS, 0xFF)


def scan_node(s, host):
    return s.row.scan_nodes()[host].node_id


def repair_node(s, host):
    return s.row.repair_nodes()[host].node_id


def random_repair_word(s, nd):
    return s.rng.getrandbits(nd.rw)


def default_cores(s, latency=1, faults=None):
    """A core per scan host with chains of different lengths."""
    faults = faults or {}
    for nd in s.row.scan_nodes():
        lengths = [3 + (5 * c + nd.host_num) % 9 for c in range(nd.chains)]
        s.core(nd.host_num, lengths, latency=latency, seed=nd.host_num + 1,
               faults=faults.get(nd.host_num, ()))


def scan_layout(s, compare):
    """Fields side by side from bit 1, for every scan host."""
    hosts = {}
    offset = 1
    for nd in s.row.scan_nodes():
        width = (3 if compare else 1) * nd.chains
        hosts[nd.host_num] = {'offset': offset, 'compare': compare}
        offset += width + 2
    return hosts, offset


def frame_words_for(s, bits):
    return (bits + s.w - 1) // s.w


def run_patterns(s, compare, patterns=3, packets=2, gap_prob=0.0, latency=1,
                 faults=None, settle=2, wait=4, care=1.0):
    default_cores(s, latency, faults)
    s.boot()
    hosts, end = scan_layout(s, compare)
    for spec in hosts.values():
        spec['care'] = care
    p = frame_words_for(s, end + 3)
    shift_frames = max(nd.chains for nd in s.row.scan_nodes()) + 2
    total = 2 * settle + wait + 1
    c = max(2, -(-total // p))
    s.frame_format(p, c, shift_frames)
    for h, spec in hosts.items():
        scan_host_setup(s, h, spec['offset'], compare, settle, wait)
    s.idle(settle + 2)
    builder = PatternBuilder(s, p, c, shift_frames, hosts)
    s.gaps(gap_prob, 4)
    for k in range(packets):
        s.scan(builder.patterns(patterns), p, restart=(k == 0))
    s.scan(builder.partial(2), p)
    s.gaps(0.0)
    s.idle(3 * 255)
    for h in hosts:
        s.reg_read(scan_node(s, h), pk.R_SH_STATUS, 5)
    read_status(s)
    return builder


# ----------------------------------------------------------------------------
# Register access
# ----------------------------------------------------------------------------
def _registers(s):
    s.boot()
    read_root(s)
    for nd in s.row.nodes:
        read_node(s, nd.node_id)

    # writable registers of every node
    for nd in s.row.nodes:
        if nd.kind == 'scan':
            s.reg_write(nd.node_id, pk.R_SH_CTRL,
                        [2, s.rng.getrandbits(11), s.rng.getrandbits(16)])
        else:
            s.reg_write(nd.node_id, 17, [1])
            for index in (22, 24):
                word = random_repair_word(s, nd)
                s.reg_write(nd.node_id, index, [word & MASK32, word >> 32])
    s.reg_write(0, pk.R_FRAME, 5 | (3 << 8) | (77 << 16))

    # broadcasts, each to one kind's range
    s.reg_write(pk.BCAST, pk.R_SH_CAPTURE, [0x0000_0310])
    s.reg_write(pk.BCAST, 17, [0])
    for nd in s.row.nodes:
        read_node(s, nd.node_id)
    read_root(s)

    # one register in the middle of a longer read and write
    node = s.row.scan_nodes()[0].node_id
    s.reg_write(node, pk.R_SH_OFFSET, [0x155, 0x0000_0102])
    s.reg_read(node, pk.R_SH_CTRL, 4)

    # packets without payload
    s.header(pk.OP_REG_WRITE, node, pk.R_SH_OFFSET, 0)
    s.header(pk.OP_REG_READ, node, 0, 0)
    s.header(pk.OP_SCAN, 0, 0, 0)
    s.reg_read(node, pk.R_SH_OFFSET, 1)
    read_status(s)
    return s


def regs_small8(s):
    return _registers(s)


def regs_small16(s):
    return _registers(s)


def regs_small32(s):
    return _registers(s)


def regs_prod(s):
    return _registers(s)


def regs_system(s):
    return _registers(s)


def regs_chain3(s):
    return _registers(s)


def regs_gaps(s):
    s.gaps(0.4, 5)
    return _registers(s)


# ----------------------------------------------------------------------------
# Scan patterns
# ----------------------------------------------------------------------------
def scan_unload(s):
    run_patterns(s, compare=0)


def scan_compare_good(s):
    run_patterns(s, compare=1, care=0.7)


def scan_compare_faulty(s):
    faults = {0: [(0, 1, 1), (2, 0, 0)], 1: [(1, 2, 1)]}
    run_patterns(s, compare=1, faults=faults)


def scan_gaps(s):
    run_patterns(s, compare=1, gap_prob=0.3, faults={1: [(0, 0, 1)]})


def scan_restart(s):
    default_cores(s, 1, {0: [(1, 0, 1)]})
    s.boot()
    hosts, end = scan_layout(s, 1)
    p = frame_words_for(s, end + 1)
    shift_frames = 9
    c = max(2, -(-9 // p))
    s.frame_format(p, c, shift_frames)
    for h, spec in hosts.items():
        scan_host_setup(s, h, spec['offset'], 1)
    s.idle(4)
    builder = PatternBuilder(s, p, c, shift_frames, hosts)
    s.scan(builder.patterns(1), p, restart=True)
    # a pattern cut short, then started again
    s.scan(builder.partial(4), p, node=7)
    s.scan(builder.patterns(2) + builder.partial(2), p, restart=True, node=31)
    s.idle(40)
    for h in hosts:
        s.reg_read(scan_node(s, h), pk.R_SH_STATUS, 5)


def scan_disabled_host(s):
    """Host 1 stays disabled with a field holding data."""
    default_cores(s, 1)
    s.boot()
    hosts, end = scan_layout(s, 0)
    p = frame_words_for(s, end + 1)
    c = max(2, -(-9 // p))
    s.frame_format(p, c, 8)
    scan_host_setup(s, 0, hosts[0]['offset'], 0)
    scan_host_setup(s, 1, hosts[1]['offset'], 0, enable=0)
    s.idle(4)
    builder = PatternBuilder(s, p, c, 8, {0: hosts[0]})
    s.scan(builder.patterns(2) + builder.partial(2), p, restart=True)
    s.idle(40)
    s.reg_read(scan_node(s, 1), pk.R_SH_STATUS, 2)


def scan_busy(s):
    """Status read while a long capture sequence runs."""
    default_cores(s, 3)
    s.boot()
    hosts, end = scan_layout(s, 0)
    p = frame_words_for(s, end + 1)
    settle, wait = 40, 20
    c = max(2, -(-(2 * settle + wait + 1) // p))
    s.frame_format(p, c, 6)
    scan_host_setup(s, 0, hosts[0]['offset'], 0, settle, wait)
    s.idle(settle + 2)
    builder = PatternBuilder(s, p, c, 6, {0: hosts[0]})
    s.scan(builder.pattern()[:6], p, restart=True)
    s.idle(10)
    s.reg_read(scan_node(s, 0), pk.R_SH_STATUS, 1)
    s.idle(2 * settle + wait + 20)
    s.reg_read(scan_node(s, 0), pk.R_SH_STATUS, 1)


# ----------------------------------------------------------------------------
# Capture sequence against a core with clock-control latency
# ----------------------------------------------------------------------------
def _pr3(s, c_frames):
    """P = 1 at full rate, host 0 with S = 1 and Q = 3 (T = 6), core latency 3."""
    default_cores(s, latency=3)
    s.boot()
    nd = s.row.scan_nodes()[0]
    hosts = {0: {'offset': 0, 'compare': 0}}
    if nd.chains > s.w:
        raise ValueError('host 0 does not fit a one-word frame')
    s.frame_format(1, c_frames, 4)
    scan_host_setup(s, 0, 0, 0, settle=1, wait=3)
    s.idle(4)
    builder = PatternBuilder(s, 1, c_frames, 4, hosts)
    s.scan(builder.patterns(3) + builder.partial(2), 1, restart=True)
    s.idle(20)
    s.reg_read(nd.node_id, pk.R_SH_STATUS, 2)
    read_status(s)


def pr3_capture_too_short(s):
    _pr3(s, 2)


def pr3_capture_long_enough(s):
    _pr3(s, 6)


# ----------------------------------------------------------------------------
# Errors and recovery
# ----------------------------------------------------------------------------
def err_crc_resync(s):
    s.boot()
    node = scan_node(s, 0)
    # the SYNC value inside a payload is data, not a header
    s.reg_write(node, pk.R_SH_OFFSET, [pk.SYNC_HEADER])
    s.reg_read(node, pk.R_SH_OFFSET, 1)
    s.bad_crc_header(pk.OP_REG_WRITE, node, pk.R_SH_OFFSET, 1)
    s.value32(0x123)
    # a good header after the bad one is not decoded until SYNC
    s.reg_write(node, pk.R_SH_OFFSET, [0x77])
    s.words([s.rng.getrandbits(s.w) for _ in range(5)])
    s.sync()
    s.reg_read(node, pk.R_SH_OFFSET, 1)
    read_status(s)
    clear_status(s)
    read_status(s)


def err_opcode(s):
    s.boot()
    node = scan_node(s, 0)
    s.header(0x5, node, 0, 3)
    s.words([s.rng.getrandbits(s.w) for _ in range(3)])
    s.reg_read(node, pk.R_SH_ID, 1)
    read_status(s)
    clear_status(s)
    # SYNC opcode with another header value
    s.header(pk.OP_SYNC, 1, 0, 2)
    s.words([s.rng.getrandbits(s.w) for _ in range(2)])
    s.reg_read(node, pk.R_SH_ID, 1)
    read_status(s)


def err_bcast_read(s):
    s.boot()
    s.reg_read(pk.BCAST, pk.R_SH_ID, 2)
    s.reg_read(scan_node(s, 0), pk.R_SH_ID, 1)
    read_status(s)


def err_absent(s):
    s.boot()
    absent = s.row.n + 1
    s.reg_write(absent, 1, [0xA5A5_5A5A])
    s.reg_read(absent, 0, 2)
    s.reg_read(s.row.n, 16, 1)
    read_status(s)


def err_length(s):
    s.boot()
    node = scan_node(s, 0)
    s.header(pk.OP_REG_WRITE, node, 30, 3)
    s.words([s.rng.getrandbits(s.w) for _ in range(3 * s.wpr)])
    s.header(pk.OP_REG_READ, node, 31, 2)
    s.words([s.rng.getrandbits(s.w) for _ in range(2 * s.wpr)])
    s.reg_read(node, pk.R_SH_ID, 1)
    s.reg_read(node, 31, 1)
    read_status(s)


def err_write_ro(s):
    s.boot()
    scan = scan_node(s, 0)
    repair = repair_node(s, 0)
    s.reg_write(0, pk.R_ROOT_ID, [0])
    read_status(s)
    clear_status(s)
    s.reg_write(0, 9, [1])
    read_status(s)
    clear_status(s)
    s.reg_write(scan, pk.R_SH_STATUS, [0xFF])
    s.reg_read(scan, pk.R_SH_STATUS, 1)
    s.reg_write(scan, pk.R_SH_CMD, [1])
    s.reg_write(scan, 20, [1])
    s.reg_read(scan, pk.R_SH_STATUS, 1)
    s.reg_write(repair, 16, [0])
    s.reg_read(repair, 19, 1)
    s.reg_write(repair, 3, [1])
    s.reg_read(repair, 19, 1)
    s.reg_write(repair, 18, [1])
    s.reg_read(repair, 19, 1)
    # broadcast to read-only SH_ID: scan hosts flag it, repair hosts ignore it
    s.reg_write(pk.BCAST, pk.R_SH_ID, [0])
    for nd in s.row.nodes:
        s.reg_read(nd.node_id, pk.R_SH_STATUS if nd.kind == 'scan' else 19, 1)
    for nd in s.row.nodes:
        if nd.kind == 'scan':
            s.reg_write(nd.node_id, pk.R_SH_CMD, [1])
        else:
            s.reg_write(nd.node_id, 18, [1])
    # a broadcast across both ranges: unimplemented 15 for scan hosts,
    # read-only RH_ID for repair hosts, then RH_CTRL
    s.reg_write(pk.BCAST, 15, [1, 2, 0])
    for nd in s.row.nodes:
        s.reg_read(nd.node_id, pk.R_SH_STATUS if nd.kind == 'scan' else 19, 1)
    read_status(s)


def err_field(s):
    default_cores(s, 1)
    s.boot()
    p = 2
    s.frame_format(p, 8, 4)
    ch = s.row.scan_nodes()[0].chains
    # host 0 ends one bit past the frame, host 1 fits
    scan_host_setup(s, 0, p * s.w - ch + 1, 0)
    scan_host_setup(s, 1, 0, 0)
    s.idle(4)
    builder = PatternBuilder(s, p, 8, 4, {1: {'offset': 0, 'compare': 0}})
    s.scan(builder.patterns(2) + builder.partial(2), p, restart=True)
    s.idle(30)
    s.reg_read(scan_node(s, 0), pk.R_SH_STATUS, 2)
    s.reg_read(scan_node(s, 1), pk.R_SH_STATUS, 2)


def err_format(s):
    s.boot()
    for value in (0 | (2 << 8) | (1 << 16), 65 | (2 << 8) | (1 << 16),
                  1 | (1 << 8) | (1 << 16), 1 | (17 << 8) | (1 << 16),
                  1 | (2 << 8)):
        s.reg_write(0, pk.R_FRAME, [value])
        s.reg_read(0, pk.R_ROOT_STATUS, 2)
        clear_status(s)
    s.reg_write(0, pk.R_FRAME, [64 | (16 << 8) | (0xFFFF << 16)])
    s.reg_read(0, pk.R_ROOT_STATUS, 2)
    s.reg_write(0, pk.R_FRAME, [1 | (2 << 8) | (1 << 16)])
    s.reg_read(0, pk.R_ROOT_STATUS, 2)


def err_sh_cmd(s):
    s.boot()
    node = scan_node(s, 0)
    s.reg_write(node, pk.R_SH_CMD, [3])
    s.reg_read(node, pk.R_SH_STATUS, 1)
    s.reg_write(node, pk.R_SH_CMD, [2])
    s.reg_read(node, pk.R_SH_STATUS, 1)
    s.reg_write(node, pk.R_SH_CMD, [1])
    s.reg_read(node, pk.R_SH_STATUS, 1)
    s.reg_read(node, pk.R_SH_CMD, 1)


# ----------------------------------------------------------------------------
# Reset and the first words after it
# ----------------------------------------------------------------------------
def reset_mid_packet(s):
    s.boot()
    node = scan_node(s, 0)
    s.reg_write(node, pk.R_SH_OFFSET, [0x22])
    s.header(pk.OP_REG_WRITE, node, pk.R_SH_OFFSET, 2)
    s.words(pk.split(0x33, s.w)[:1])
    s.reset(3)
    s.wait_done()
    s.idle(2)
    # the rest of the cut packet, then SYNC
    s.words(pk.split(0x33, s.w)[1:] + pk.split(0x44, s.w))
    s.sync()
    s.reg_read(node, pk.R_SH_OFFSET, 2)
    read_status(s)


def reset_first_words(s):
    """Words sent while the load runs are dropped and flagged."""
    s.reset(2)
    s.idle(3)
    node = scan_node(s, 0)
    s.sync()
    s.reg_write(node, pk.R_SH_OFFSET, [0x5])
    s.wait_done()
    s.idle(3)
    s.reg_read(node, pk.R_SH_OFFSET, 1)
    s.sync()
    s.reg_read(node, pk.R_SH_OFFSET, 1)
    read_status(s)


def pr4_stream_in_load(s):
    """A stream begun inside the load acts on nothing until the next SYNC."""
    s.reset(2)
    s.idle(3)
    node = scan_node(s, 0)
    s.sync()
    s.wait_done()
    # the tester goes on with a packet that looks whole
    s.reg_write(node, pk.R_SH_OFFSET, [0x66])
    s.reg_write(0, pk.R_FRAME, [3 | (4 << 8) | (9 << 16)])
    s.sync()
    s.reg_read(node, pk.R_SH_OFFSET, 1)
    s.reg_read(0, pk.R_ROOT_STATUS, 2)


# ----------------------------------------------------------------------------
# Root accesses in stream order
# ----------------------------------------------------------------------------
def _status_read_clear(s, gap):
    s.boot()
    s.bad_crc_header(pk.OP_REG_READ, 1, 0, 1)
    s.sync()
    s.header(0x7, 0, 0, 0)
    read_status(s)
    s.idle(gap)
    clear_status(s)
    s.idle(gap)
    read_status(s)


def pr1_status_clear_b2b(s):
    _status_read_clear(s, 0)


def pr1_status_clear_gap(s):
    _status_read_clear(s, s.row.n + 5)


def _frame_then_scan(s, gap_prob):
    default_cores(s, 1)
    s.boot()
    hosts, end = scan_layout(s, 0)
    p = frame_words_for(s, end + 1)
    c = max(2, -(-9 // p))
    for h, spec in hosts.items():
        scan_host_setup(s, h, spec['offset'], 0)
    s.idle(4)
    builder = PatternBuilder(s, p, c, 5, hosts)
    s.gaps(gap_prob, 6)
    s.frame_format(p, c, 5)
    s.scan(builder.patterns(2), p, restart=True)
    # a second format, taken at the next header
    s.frame_format(p + 1, c, 5)
    builder.p = p + 1
    s.scan(builder.patterns(1) + builder.partial(2), p + 1)
    s.gaps(0.0)
    s.idle(40)
    s.reg_read(0, pk.R_FRAME, 1)
    for h in hosts:
        s.reg_read(scan_node(s, h), pk.R_SH_STATUS, 2)


def pr1_frame_scan_b2b(s):
    _frame_then_scan(s, 0.0)


def pr1_frame_scan_gap(s):
    _frame_then_scan(s, 0.5)


def scan_prod(s):
    """Compare mode on the production row, with one faulty core."""
    run_patterns(s, compare=1, patterns=2, packets=1,
                 faults={2: [(5, 1, 1)]})


def scan_clear_between(s):
    """CLEAR between two runs restarts the shift numbers and fail records."""
    builder = run_patterns(s, compare=1, patterns=2, packets=1,
                           faults={0: [(1, 1, 1)], 1: [(0, 0, 0)]})
    # CLEAR by broadcast, which repair hosts ignore without a flag
    s.reg_write(pk.BCAST, pk.R_SH_CMD, [1])
    for nd in s.row.scan_nodes():
        s.reg_read(nd.node_id, pk.R_SH_STATUS, 5)
    s.reg_read(repair_node(s, 0), 19, 1)
    s.scan(builder.patterns(2) + builder.partial(2), builder.p)
    s.idle(3 * 255)
    for nd in s.row.scan_nodes():
        s.reg_read(nd.node_id, pk.R_SH_STATUS, 5)


def scan_high_offset(s):
    """Fields at the top of a 64-word frame, one straddling two words."""
    default_cores(s, 2)
    s.boot()
    p = 64
    top = p * s.w
    ch0 = s.row.scan_nodes()[0].chains
    ch1 = s.row.scan_nodes()[1].chains
    hosts = {0: {'offset': top - ch0, 'compare': 0},
             1: {'offset': top - ch0 - 3 * ch1 - 7, 'compare': 1}}
    s.frame_format(p, 2, 7)
    for h, spec in hosts.items():
        scan_host_setup(s, h, spec['offset'], spec['compare'])
    s.idle(4)
    builder = PatternBuilder(s, p, 2, 7, hosts)
    s.scan(builder.patterns(2) + builder.partial(2), p, restart=True)
    s.idle(40)
    for h in hosts:
        s.reg_read(scan_node(s, h), pk.R_SH_STATUS, 5)


def scan_disable_ends_sequence(s):
    """Disabling a host inside its capture sequence ends it."""
    default_cores(s, 2)
    s.boot()
    hosts, end = scan_layout(s, 0)
    p = frame_words_for(s, end + 1)
    settle, wait = 60, 10
    s.frame_format(p, 2, 5)
    node = scan_node(s, 0)
    scan_host_setup(s, 0, hosts[0]['offset'], 0, settle, wait)
    s.idle(settle + 2)
    builder = PatternBuilder(s, p, 2, 5, {0: hosts[0]})
    frames = builder.partial(5)
    s.scan(frames, p, restart=True)
    # inside the first settle phase, so capture_en never comes
    s.reg_write(node, pk.R_SH_CTRL, [0])
    s.reg_read(node, pk.R_SH_STATUS, 1)
    s.reg_write(node, pk.R_SH_CTRL, [1])
    s.idle(settle + 2)
    builder = PatternBuilder(s, p, 2, 5, {0: hosts[0]})
    s.scan(builder.partial(5) + [builder.capture_frame()] * 2, p, restart=True)
    s.idle(3 * 255)
    s.reg_read(node, pk.R_SH_STATUS, 2)


def scan_fail_count_saturates(s):
    """More than 65,535 failing shifts: FAIL_COUNT stops at 0xFFFF."""
    for nd in s.row.scan_nodes():
        s.core(nd.host_num, [1] * nd.chains, latency=1, seed=1)
    s.boot()
    nd = s.row.scan_nodes()[0]
    ch = nd.chains
    shift_frames = 33000
    s.frame_format(1, 9, shift_frames)
    scan_host_setup(s, 0, 0, 1)
    s.idle(4)
    # expected bits inverted, all cared for, so every shift fails
    good = s.cores[0].copy_good()
    frames = []
    for _ in range(2):
        for _ in range(shift_frames):
            scan_in = s.rng.getrandbits(ch)
            leaving = good.shift(scan_in)
            expected = ~leaving & ((1 << ch) - 1)
            care = (1 << ch) - 1
            frames.append(scan_in | (expected << ch) | (care << (2 * ch)))
        good.capture()
        frames += [0] * 9
    s.scan_many(frames, 1, restart=True)
    s.idle(40)
    s.reg_read(nd.node_id, pk.R_SH_STATUS, 5)


def reset_mid_scan(s):
    """Reset inside a pattern, then scan again from a new start."""
    default_cores(s, 2)
    s.boot()
    hosts, end = scan_layout(s, 1)
    p = frame_words_for(s, end + 1)
    c = max(2, -(-9 // p))
    s.frame_format(p, c, 6)
    for h, spec in hosts.items():
        scan_host_setup(s, h, spec['offset'], 1)
    s.idle(4)
    builder = PatternBuilder(s, p, c, 6, hosts)
    frames = builder.patterns(1)
    s.scan_header(len(frames) + 6, restart=True)
    for bits in frames:
        s.frame(bits, p)
    words = pk.frame_words(builder.shift_frame(), p, s.w)
    s.words(words[:max(1, p // 2)])
    s.reset(2)
    s.wait_done()
    s.idle(2)
    s.sync()
    for h, spec in hosts.items():
        s.reg_read(scan_node(s, h), pk.R_SH_STATUS, 5)
    s.frame_format(p, c, 6)
    for h, spec in hosts.items():
        scan_host_setup(s, h, spec['offset'], 1)
    s.idle(4)
    builder = PatternBuilder(s, p, c, 6, hosts)
    s.scan(builder.patterns(2) + builder.partial(2), p, restart=True)
    s.idle(3 * 255)
    for h in hosts:
        s.reg_read(scan_node(s, h), pk.R_SH_STATUS, 5)


def scan_status_t3(s):
    """A status read whose snapshot falls exactly in cycle t + 3."""
    for nd in s.row.scan_nodes():
        s.core(nd.host_num, [2] * nd.chains, latency=1, seed=4)
    s.boot()
    nd = s.row.scan_nodes()[0]
    ch = nd.chains
    s.frame_format(1, 9, 4)
    scan_host_setup(s, 0, 0, 1)
    s.idle(4)
    good = s.cores[0].copy_good()
    for _ in range(3):
        scan_in = s.rng.getrandbits(ch)
        leaving = good.shift(scan_in)
        expected = leaving ^ 1
        frame = scan_in | (expected << ch) | (((1 << ch) - 1) << (2 * ch))
        s.scan([frame], 1)
        # header, one idle cycle, then the payload: with W = 32 the first
        # payload word is at the host three cycles after the frame's word
        s.header(pk.OP_REG_READ, nd.node_id, pk.R_SH_STATUS, 5)
        s.idle(1)
        s.words([0] * (5 * s.wpr))
        s.idle(5)


def _random_mix(s, packets=160):
    """Random packets of every kind with gaps, scan patterns among them."""
    default_cores(s, 2, {0: [(1, 0, 1)], 1: [(2, 1, 0)]})
    s.boot()
    hosts, end = scan_layout(s, 1)
    p = frame_words_for(s, end + 1)
    c = max(2, -(-9 // p))
    shift_frames = 6
    s.frame_format(p, c, shift_frames)
    for h, spec in hosts.items():
        scan_host_setup(s, h, spec['offset'], 1)
    s.idle(4)
    builder = PatternBuilder(s, p, c, shift_frames, hosts)
    rng = s.rng
    s.gaps(0.25, 3)
    first_scan = True
    for _ in range(packets):
        kind = rng.choice(['read', 'read', 'write', 'scan', 'scan', 'status',
                           'crc', 'opcode', 'absent', 'bcast_read', 'length',
                           'format', 'ro', 'sync'])
        nd = rng.choice(s.row.nodes)
        if kind == 'read':
            if nd.kind == 'scan':
                index = rng.choice([0, 1, 2, 3, 4, 10, 15, 20])
            else:
                index = rng.choice([16, 17, 20, 21, 22, 23, 24, 25, 30, 2])
            s.reg_read(nd.node_id, index, rng.randint(1, 3))
        elif kind == 'write':
            if nd.kind == 'repair':
                word = random_repair_word(s, nd)
                index = rng.choice([22, 24])
                s.reg_write(nd.node_id, index, [word & MASK32, word >> 32])
            else:
                s.reg_write(nd.node_id, pk.R_SH_CMD, [rng.choice([2, 6, 0x80])])
        elif kind == 'scan':
            frames = builder.patterns(rng.randint(1, 2))
            s.scan(frames, p, restart=first_scan)
            first_scan = False
        elif kind == 'status':
            read_status(s)
            if rng.random() < 0.5:
                clear_status(s)
        elif kind == 'crc':
            s.bad_crc_header(rng.choice([1, 2, 3]), nd.node_id, 1, 1,
                             flip=rng.randint(1, 255))
            s.words([rng.getrandbits(s.w) for _ in range(rng.randint(0, 6))])
            s.sync()
        elif kind == 'opcode':
            length = rng.randint(0, 4)
            s.header(rng.choice([0, 4, 7, 0xF]), nd.node_id, 0, length)
            s.words([rng.getrandbits(s.w) for _ in range(length)])
        elif kind == 'absent':
            if s.row.n + 1 <= 30:
                s.reg_read(rng.randint(s.row.n + 1, 30), 0, 1)
        elif kind == 'bcast_read':
            s.reg_read(pk.BCAST, 0, rng.randint(0, 2))
        elif kind == 'length':
            s.header(pk.OP_REG_WRITE, nd.node_id, 31, 2)
            s.words([rng.getrandbits(s.w) for _ in range(2 * s.wpr)])
        elif kind == 'format':
            s.reg_write(0, pk.R_FRAME, [rng.choice([0, 65, 1 | (1 << 8)])])
        elif kind == 'ro':
            s.reg_write(nd.node_id, 0 if nd.kind == 'scan' else 16, [0])
        else:
            s.sync()
    s.scan(builder.partial(2), p)
    s.gaps(0.0)
    s.idle(3 * 255)
    for h in hosts:
        s.reg_read(scan_node(s, h), pk.R_SH_STATUS, 5)
    read_status(s)


def random_mix_small8(s):
    _random_mix(s)


def random_mix_small16(s):
    _random_mix(s)


def random_mix_small32(s):
    _random_mix(s)


def random_mix_prod(s):
    _random_mix(s, 100)


# ----------------------------------------------------------------------------
# Variants on other word widths
# ----------------------------------------------------------------------------
def pr1_status_clear_b2b_w32(s):
    _status_read_clear(s, 0)


def pr1_frame_scan_b2b_w32(s):
    _frame_then_scan(s, 0.0)


def err_crc_resync_w16(s):
    err_crc_resync(s)


def err_crc_resync_w32(s):
    err_crc_resync(s)


# ----------------------------------------------------------------------------
# Reset release edge
# ----------------------------------------------------------------------------
def _word_after_release(s, delay):
    """One word 'delay' cycles after rst_n rises, then a status read."""
    s.reset(1)
    s.idle(delay)
    s.word(0x5A & ((1 << s.w) - 1))
    s.wait_done()
    s.idle(2)
    s.sync()
    read_status(s)


def reset_release_quiet(s):
    """A word at the second edge after rst_n rises is not taken."""
    _word_after_release(s, 1)


def reset_release_drop(s):
    """A word at the third edge is dropped by the running load and flagged."""
    _word_after_release(s, 2)


def scan_format_lowered(s):
    """FRAME writes that lower L, then C, below the frame a pattern reached,
    each taken into use at the next SCAN header without a restart."""
    default_cores(s, 1)
    s.boot()
    hosts, end = scan_layout(s, 0)
    p = frame_words_for(s, end + 1)
    c = max(3, -(-9 // p))
    s.frame_format(p, c, 2 * c)
    for h, spec in hosts.items():
        scan_host_setup(s, h, spec['offset'], 0)
    s.idle(4)
    builder = PatternBuilder(s, p, c, 2 * c, hosts)
    s.scan(builder.partial(c + 4), p, restart=True)
    s.frame_format(p, c, 1)
    s.scan(builder.partial(3 * (1 + c) + 1), p)
    s.frame_format(p, 2 * c, 2)
    s.scan(builder.partial(c + 6), p, restart=True)
    s.frame_format(p, c, 2)
    s.scan(builder.partial(3 * (2 + c)), p)
    s.idle(40)
    for h in hosts:
        s.reg_read(scan_node(s, h), pk.R_SH_STATUS, 2)


def scan_reset_format(s):
    """Patterns with the frame format of reset (P = 1, L = 1, C = 2), which
    no FRAME write has changed, and the shortest capture sequence."""
    default_cores(s, 1)
    s.boot()
    hosts, end = scan_layout(s, 0)
    if frame_words_for(s, end) != 1:
        raise ScenarioError('the fields do not fit one word')
    for h, spec in hosts.items():
        scan_host_setup(s, h, spec['offset'], 0, settle=0, wait=1)
    s.idle(4)
    builder = PatternBuilder(s, 1, 2, 1, hosts)
    s.scan(builder.patterns(6) + builder.partial(2), 1, restart=True)
    s.idle(40)
    for h in hosts:
        s.reg_read(scan_node(s, h), pk.R_SH_STATUS, 2)
