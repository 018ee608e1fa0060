# ============================================================================
# test_scan.py : scan host and core behaviour of the model
# ============================================================================
import pytest

from psnmodel import packets as pk
from psnmodel.core import CoreModel
from psnmodel.scenario import PatternBuilder, Scenario, scan_host_setup

SETTLE = 2
WAIT = 4


def field(bits, offset, width):
    return (bits >> offset) & ((1 << width) - 1)


def setup(config, compare, faults=None, latency=1, p=None, c=None, shifts=6,
          settle=SETTLE, wait=WAIT, seed=3):
    s = Scenario(config, 'unit', seed)
    for nd in s.row.scan_nodes():
        lengths = [2 + (3 * k + nd.host_num) % 5 for k in range(nd.chains)]
        s.core(nd.host_num, lengths, latency=latency, seed=nd.host_num,
               faults=(faults or {}).get(nd.host_num, ()))
    s.boot()
    hosts = {}
    offset = 2
    for nd in s.row.scan_nodes():
        hosts[nd.host_num] = {'offset': offset, 'compare': compare}
        offset += (3 if compare else 1) * nd.chains + 1
    if p is None:
        p = -(-(offset + 1) // s.w)
    total = 2 * settle + wait + 1
    if c is None:
        c = max(2, -(-total // p))
    s.frame_format(p, c, shifts)
    for h, spec in hosts.items():
        scan_host_setup(s, h, spec['offset'], compare, settle, wait)
    s.idle(settle + 2)
    builder = PatternBuilder(s, p, c, shifts, hosts)
    return s, builder, hosts, p, c


def independent_leaving(core0, log, faults, shifts_per_pattern):
    """Leaving bits of a core fed the same scan-in bits, captured after
    every pattern, built apart from the host model."""
    core = CoreModel(core0.lengths, core0.latency, core0.seed, faults,
                     core0.state)
    out = []
    for k, (scan_in, _) in enumerate(log):
        out.append(core.shift(scan_in))
        if (k + 1) % shifts_per_pattern == 0:
            core.capture()
    return out


@pytest.mark.parametrize('config', [1, 2, 3])
def test_unload_responses_two_frames_later(config):
    s, builder, hosts, p, c = setup(config, compare=0)
    start = {h: CoreModel(core.lengths, core.latency, core.seed, (),
                          core.state) for h, core in s.cores.items()}
    frames = builder.patterns(2) + builder.partial(2)
    firsts = s.scan(frames, p, restart=True)
    s.finish()
    for h, spec in hosts.items():
        ch = s.row.scan_nodes()[h].chains
        leaving = independent_leaving(start[h], builder.shift_log[h], (), 6)
        shift_frames = [f for f in range(len(frames))
                        if f % (6 + c) < 6 and f < len(frames)]
        assert len(shift_frames) == len(leaving)
        for k, f in enumerate(shift_frames):
            if f + 2 >= len(frames):
                continue
            out = s.frame_out(firsts[f + 2], p)
            assert field(out, spec['offset'], ch) == leaving[k], (h, k)
        # frames whose frame f - 2 was a capture frame carry zeros
        for f in range(2, len(frames)):
            if (f - 2) % (6 + c) >= 6:
                assert field(s.frame_out(firsts[f], p), spec['offset'], ch) == 0


def test_compare_good_core_has_no_fail():
    s, builder, hosts, p, c = setup(2, compare=1)
    s.scan(builder.patterns(3) + builder.partial(2), p, restart=True)
    s.idle(40)
    reads = [s.reg_read(s.row.scan_nodes()[h].node_id, pk.R_SH_STATUS, 5)
             for h in hosts]
    for h, handle in zip(hosts, reads):
        st, shifts, count, first, mask = s.values(handle)
        assert st & 1 == 0
        assert shifts == 3 * 6 + 2
        assert count == 0 and first == 0 and mask == 0


def test_compare_faulty_core_first_fail():
    faults = {0: [(1, 0, 1), (2, 1, 0)]}
    s, builder, hosts, p, c = setup(2, compare=1, faults=faults)
    start = CoreModel(s.cores[0].lengths, 1, s.cores[0].seed, (),
                      s.cores[0].state)
    s.scan(builder.patterns(3) + builder.partial(2), p, restart=True)
    s.idle(40)
    handle = s.reg_read(s.row.scan_nodes()[0].node_id, pk.R_SH_STATUS, 5)
    st, shifts, count, first, mask = s.values(handle)
    good = independent_leaving(start, builder.shift_log[0], (), 6)
    bad = independent_leaving(start, builder.shift_log[0], faults[0], 6)
    fails = [g ^ b for g, b in zip(good, bad)]
    failing = [k for k, f in enumerate(fails) if f]
    assert failing, 'the faults never show'
    assert st & 1 == 1
    assert count == len(failing)
    assert first == failing[0]
    assert mask == fails[failing[0]]


def test_shift_and_capture_cycles():
    s, builder, hosts, p, c = setup(1, compare=0, latency=2)
    firsts = s.scan(builder.patterns(1), p, restart=True)
    s.finish()
    nd = s.row.scan_nodes()[0]
    host = s.net.hosts[nd.node_id]
    shift_cycles = [cycle for _, cycle in host.shift_events]
    expected = []
    for f in range(6):
        t = s.accept_cycle(firsts[f] + p - 1) + 1 + nd.node_id
        expected.append(t + 1)
    assert shift_cycles == expected
    t = expected[-1] - 1
    assert [cycle for _, cycle in host.capture_events] == [t + 2 + SETTLE]
    assert [(cycle, value) for _, cycle, value in host.enable_events][-2:] == \
        [(t + 2, 0), (t + 3 + SETTLE + WAIT, 1)]
    core = s.cores[0]
    assert core.captures == 1 and core.capture_violations == 0


@pytest.mark.parametrize('c_frames,error', [(2, 1), (6, 0)])
def test_capture_sequence_length(c_frames, error):
    """P = 1, S = 1, Q = 3, so T = 6 and C = 6 is the shortest that works."""
    s = Scenario(1, 'unit', 5)
    s.core(0, [3, 2, 4], latency=3)
    s.core(1, [1, 2, 3, 2, 1], latency=1)
    s.boot()
    s.frame_format(1, c_frames, 4)
    scan_host_setup(s, 0, 0, 0, settle=1, wait=3)
    s.idle(3)
    builder = PatternBuilder(s, 1, c_frames, 4, {0: {'offset': 0, 'compare': 0}})
    s.scan(builder.patterns(3) + builder.partial(2), 1, restart=True)
    s.idle(10)
    handle = s.reg_read(s.row.scan_nodes()[0].node_id, pk.R_SH_STATUS, 2)
    st, shifts = s.values(handle)
    assert (st >> 1) & 1 == error
    if error:
        assert shifts < 3 * 4 + 2
    else:
        assert shifts == 3 * 4 + 2
        assert s.cores[0].capture_violations == 0


def test_field_beyond_frame():
    s = Scenario(1, 'unit', 2)
    s.core(0, [2, 2, 2])
    s.core(1, [2] * 5)
    s.boot()
    s.frame_format(2, 8, 3)
    scan_host_setup(s, 0, 14, 0)
    s.idle(4)
    s.scan([0xFFFF] * 11, 2, restart=True)
    s.idle(10)
    handle = s.reg_read(1, pk.R_SH_STATUS, 2)
    assert s.values(handle) == [1 << 2, 0]
    assert s.cores[0].shifts == 0


def test_core_capture_function_is_deterministic():
    core = CoreModel([3, 5], latency=1, seed=2, state=[0b101, 0b10011])
    other = CoreModel([3, 5], latency=1, seed=2, state=[0b101, 0b10011])
    core.capture()
    other.capture()
    assert core.state == other.state
    faulty = CoreModel([3, 5], latency=1, seed=2, faults=[(1, 4, 1)],
                       state=[0b101, 0b10011])
    faulty.capture()
    assert faulty.state[1] == core.state[1] | 0b10000


def test_status_reflects_shift_in_cycle_t_plus_3():
    import scenarios_net
    s = Scenario(3, 'unit', 1)
    scenarios_net.scan_status_t3(s)
    s.finish()
    words = [wd for wd in s.net.egress if wd.src == 'in']
    frames = [wd for wd in words if wd.kind == 3]
    payload = [wd for wd in words if wd.kind == 2 and not wd.write]
    assert len(frames) == 3 and len(payload) == 15
    values = []
    for k, frame in enumerate(frames):
        first = payload[5 * k]
        assert first.accept - frame.accept == 3
        values.append([wd.data for wd in payload[5 * k:5 * k + 5]])
    for k, (st, shifts, count, first, mask) in enumerate(values):
        assert st & 1 == 1
        assert shifts == k + 1 and count == k + 1
        assert first == 0 and mask == 1


# ----------------------------------------------------------------------------
# SH_CAPTURE writes inside a capture sequence
# ----------------------------------------------------------------------------
def capture_phase_range(phase, t, settle, wait):
    """First and last cycle of a phase, for the old S and Q."""
    end = t + 2 * settle + wait + 2
    return {
        'after': (t + 2, t + 1 + settle),
        'settle': (t + 2, t + 1 + settle),
        'capture': (t + 2 + settle, t + 2 + settle),
        'wait': (t + 3 + settle, t + 2 + settle + wait),
        'final': (t + 3 + settle + wait, end),
        'last': (end, end),
        'next': (end, end),
    }[phase]


@pytest.mark.parametrize('config', [1, 3])
@pytest.mark.parametrize('kind', ['s_up', 's_down', 'q_up', 'q_down'])
def test_capture_write_inside_sequence(config, kind):
    import scenarios_capture
    s = Scenario(config, 'unit', 1)
    scenarios_capture.capture_run(s, kind)
    s.finish()
    run = s.capture_run
    old = run.old
    new = run.new
    wpr = s.wpr
    host = s.net.hosts[run.node]
    out = dict((wd.index, wd.data) for wd in s.net.egress if wd.src == 'in')

    def value(first, k=0):
        return pk.join([out[first + k * wpr + i] for i in range(wpr)], s.w)

    assert [(r['phase'], r['probe']) for r in run.steps] == \
        [(ph, pr) for ph in scenarios_capture.PHASES
         for pr in scenarios_capture.PROBES[ph]]
    sequences = []
    for r in run.steps:
        t = r['t']
        own = new if r['phase'] == 'before' else old
        own_total = 2 * own[0] + own[1] + 1
        assert r['own'] == own_total

        # effect edge in its phase, and the nearest edges around t + 1
        if r['phase'] == 'before':
            assert r['edge'] == t - wpr - 1
        else:
            low, high = capture_phase_range(r['phase'], t, *old)
            assert low <= r['edge'] <= high, r
        if r['phase'] == 'after':
            assert r['edge'] == t + 2 * wpr

        # the probe frame against the sequence's own T
        x = r['probe_frame']
        if r['probe'] == 'inside':
            assert x == t + own_total
        elif r['probe'] == 'outside':
            assert x == t + 1 + own_total
        else:
            assert x >= t + 1 + own_total
        refused = x < t + 1 + own_total
        status, shifts = value(r['status']), value(r['status'], 1)
        assert (status >> 1) & 1 == refused, r
        assert (status >> 5) & 1 == 0
        assert shifts == 2
        if r['phase'] == 'next':
            assert r['edge'] < x

        # BUSY from the sequences' own cycles
        spans = [(t + 2, t + 1 + own_total),
                 (r['t2'] + 2, r['t2'] + 1 + 2 * new[0] + new[1] + 1)]
        for cycle, first in r['reads']:
            busy = any(a <= cycle <= b for a, b in spans)
            assert (value(first) >> 5) & 1 == busy, (r, cycle)
        sequences.append((t, own))
        sequences.append((r['t2'], new))

    # one shift per sequence, at t + 1
    assert [cycle for _, cycle in host.shift_events] == [t + 1 for t, _ in sequences]

    # capture_en and scan_en of every sequence, from its own S and Q
    captures = [cycle for _, cycle in host.capture_events]
    assert captures == [t + 2 + settle for t, (settle, _) in sequences]
    falls_rises = [(cycle, v) for _, cycle, v in host.enable_events][1:]
    expected = []
    for t, (settle, wait) in sequences:
        expected += [(t + 2, 0), (t + 3 + settle + wait, 1)]
    assert falls_rises == expected
    core = s.cores[run.host]
    assert core.captures == len(sequences)
    assert core.capture_violations == 0 and core.shift_violations == 0
