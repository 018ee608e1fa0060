# ============================================================================
# test_block.py : rules of the specification on the model, pin by pin
# ============================================================================
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from stcmodel import block as bk  # noqa: E402
from stcmodel import tables  # noqa: E402
from stcmodel.block import Block, EnginePort, Inputs  # noqa: E402

ACCEPT = 8
T = 40


# ----------------------------------------------------------------------------
# Engine port
# ----------------------------------------------------------------------------
def run_port(done, pass_, go_edges, last=120, port=None):
    """Drive a port with done[t] and pass_[t] (pins in cycle t, default 0)
    and steps starting at go_edges. Returns (port, {edge: decision},
    {edge: start level after the edge})."""
    port = port or EnginePort(0, ACCEPT)
    decisions = {}
    start = {}
    for t in range(1, last):
        decided = port.edge(t, done.get(t, 0), pass_.get(t, 0), int(t in go_edges), 1, T)
        if decided is not None:
            decisions[t] = decided
        start[t] = port.start
    return port, decisions, start


def level(first, last, value=1):
    return dict((t, value) for t in range(first, last + 1))


def test_fresh_engine_accepted_at_once():
    # done pin rises in cycle 30: seen at 32, outcome at 33 from pass at 31
    done = level(30, 200)
    pass_ = level(31, 200)
    port, decisions, start = run_port(done, pass_, {10})
    assert decisions == {33: (bk.OUT_PASS, 33, 10)}
    assert start[9] == 0 and start[10] == 1 and start[32] == 1 and start[33] == 0


def test_pass_sampled_one_cycle_after_done():
    # pass valid one cycle after done at the pin: P(e + 1) sees it
    done = level(30, 200)
    pass_ = level(31, 200)
    pass_[30] = 0
    _, decisions, _ = run_port(done, pass_, {10})
    assert decisions[33][0] == bk.OUT_PASS
    # pass valid only two cycles after done comes too late
    pass_[31] = 0
    _, decisions, _ = run_port(done, pass_, {10})
    assert decisions[33][0] == bk.OUT_FAIL


def test_done_high_refused_and_accepted_at_window_end():
    done = level(1, 200)
    _, decisions, start = run_port(done, level(1, 200), {10})
    assert decisions == {10 + ACCEPT: (bk.OUT_REFUSED, 10 + ACCEPT, None)}
    assert start[10 + ACCEPT - 1] == 1 and start[10 + ACCEPT] == 0
    # low at the pin in cycle s + ACCEPT - 2: seen low at the window end
    done = level(1, 10 + ACCEPT - 3)
    done.update(level(40, 200))
    _, decisions, _ = run_port(done, level(1, 200), {10})
    assert decisions == {43: (bk.OUT_PASS, 43, 10 + ACCEPT)}
    # one cycle later is a refusal
    done = level(1, 10 + ACCEPT - 2)
    done.update(level(40, 200))
    _, decisions, _ = run_port(done, level(1, 200), {10})
    assert decisions[10 + ACCEPT][0] == bk.OUT_REFUSED


def test_busy_after_seen():
    done = level(3, 5)
    _, decisions, start = run_port(done, {}, {20})
    assert decisions == {20: (bk.OUT_BUSY, 20, None)}
    assert start[20] == 0


def test_timeout_hung_and_seen_rise():
    # accepted at once, no done until long after the watchdog
    done = level(90, 200)
    port, decisions, _ = run_port(done, level(90, 200), {10, 60, 100}, last=150)
    assert decisions[10 + T] == (bk.OUT_TIMEOUT, 10 + T, 10)
    # hung at the next step: HUNG without a start
    assert decisions[60] == (bk.OUT_HUNG, 60, None)
    # the rise seen at 92 clears HUNG, so the step at 100 runs (done high)
    assert decisions[100 + ACCEPT][0] == bk.OUT_REFUSED
    assert port.hung == 0


def test_timeout_with_done_seen_high_sets_no_hung():
    # rule 5 would decide at s + T; done seen high there
    done = level(10 + T - 3, 200)
    port, decisions, _ = run_port(done, level(1, 200), {10}, last=80)
    assert decisions == {10 + T: (bk.OUT_TIMEOUT, 10 + T, 10)}
    assert port.hung == 0
    # done seen low at s + T and high one edge later: HUNG for one edge
    done = level(10 + T - 1, 200)
    port = EnginePort(0, ACCEPT)
    for t in range(1, 10 + T + 1):
        port.edge(t, done.get(t, 0), 1, int(t == 10), 1, T)
    assert port.hung == 1
    port.edge(10 + T + 1, 1, 1, 0, 0, T)
    assert port.hung == 0


def test_hung_not_cleared_by_high_level():
    # TIMEOUT at 50 with done low; done then stays low, later goes high
    done = level(70, 200)
    port, decisions, _ = run_port(done, {}, {10}, last=70)
    assert port.hung == 1
    # the level seen at 72 is a rise and clears it; no rise, no clear
    port2, _, _ = run_port({}, {}, {10}, last=70)
    for t in range(70, 90):
        port2.edge(t, 0, 0, 0, 0, T)
    assert port2.hung == 1


# ----------------------------------------------------------------------------
# Block
# ----------------------------------------------------------------------------
class Bench:
    def __init__(self, config=3):
        self.row = tables.row(config)
        self.block = Block(self.row)
        self.inputs = Inputs()
        self.t = 0
        self.done = 0

    def cycle(self, apb=None):
        self.t += 1
        self.inputs.apb = apb
        out = self.block.cycle(self.inputs)
        self.inputs.apb = None
        return out

    def reset(self, low=3):
        self.inputs.rst_n = 0
        outs = [self.cycle() for _ in range(low)]
        self.inputs.rst_n = 1
        self.r = self.t + 1
        outs.append(self.cycle())
        return outs

    def wait_release(self):
        """Cycles until the power-on schedule has released the system."""
        while not self.block.released:
            self.cycle()

    def write(self, addr, data, strb=0xF):
        self.cycle()
        return self.cycle(apb=(1, addr, data, strb))

    def read(self, addr):
        self.cycle()
        return self.cycle(apb=(0, addr, 0, 0))


def released_bench():
    """A bench of the TEST row reset with por_go high, after its power-on
    schedule has released the system."""
    bench = Bench()
    bench.inputs.por_go = 1
    bench.reset()
    bench.wait_release()
    return bench


def test_reset_release_and_power_on_request():
    bench = Bench()
    bench.inputs.por_go = 1
    assert all(out.pready == 0 for out in bench.reset())
    outs = [bench.cycle() for _ in range(5)]
    r = bench.r
    assert [out.pready for out in outs] == [0, 1, 1, 1, 1]
    assert bench.block.sched.request == r + 4
    assert bench.block.status_word() & 1 << bk.ST_BUSY


def test_first_access_edge_is_r_plus_2():
    bench = Bench()
    bench.reset()
    out = bench.read(bk.R_CONFIG)
    assert bench.t == bench.r + 2 and out.pready == 1
    assert out.prdata == 4 | 4 << 8 | 8 << 16


def test_reads_in_access_cycle_only():
    bench = Bench()
    bench.reset()
    bench.cycle()
    setup = bench.cycle()
    out = bench.cycle(apb=(0, bk.R_HOLD_WAIT, 0, 0))
    assert setup.prdata == 0 and out.prdata == 20
    assert bench.read(bk.R_CTRL).prdata == 0
    out = bench.read(0x30)
    assert out.pslverr == 1 and out.prdata == 0


def test_write_errors():
    bench = Bench()
    bench.inputs.por_go = 1
    bench.reset()
    assert bench.write(bk.R_PERIOD, 5).pslverr == 1
    assert bench.block.flags['write_locked'] == 1
    bench.wait_release()
    assert bench.write(bk.R_PERIOD, 5, strb=0x7).pslverr == 1
    assert bench.block.period == 500
    assert bench.write(bk.R_STATUS, 5).pslverr == 1
    assert bench.write(bk.R_PERIOD, 5).pslverr == 0 and bench.block.period == 5
    out = bench.write(bk.R_CTRL, bk.CTRL_CLEAR | 0x1234 << 16)
    assert out.pslverr == 1 and bench.block.flags['key_error'] == 1
    assert bench.block.flags['fault_noncrit'] == 1
    assert bench.write(bk.R_CTRL, bk.CTRL_CLEAR | bk.KEYED).pslverr == 0
    assert bench.block.flags['fault_noncrit'] == 0
    assert bench.write(bk.R_CTRL, bk.CTRL_LOCK | bk.KEYED).pslverr == 0
    assert bench.write(bk.R_PERIOD, 6).pslverr == 1 and bench.block.period == 5


def test_stale_ack_and_missed_window():
    bench = released_bench()
    bench.inputs.ack = 1
    out = bench.write(bk.R_CTRL, bk.CTRL_START | bk.KEYED)
    a = bench.t
    assert out.pslverr == 0 and bench.block.busy
    for _ in range(bench.row.hold_wait + 2):
        out = bench.cycle()
        assert out.sys_hold_req == 0
    sched = bench.block.schedules[-1]
    assert sched.missed and sched.z == a + bench.row.hold_wait
    assert bench.block.flags['fault_noncrit'] and bench.block.missed_count == 1



def test_missed_window_and_timer_request_count_two():
    # PERIOD equal to HOLD_WAIT and no grant: the window ends at the next
    # request, which BUSY refuses, so that edge adds two
    bench = released_bench()
    hold_wait = bench.row.hold_wait
    assert bench.write(bk.R_PERIOD, hold_wait).pslverr == 0
    assert bench.write(bk.R_SCHED, bench.block.sched_word() | 1 << 24).pslverr == 0
    while not bench.block.busy:
        bench.cycle()
    a = bench.t
    while bench.t < a + hold_wait - 1:
        bench.cycle()
    assert bench.block.missed_count == 0
    bench.cycle()
    assert bench.block.schedules[-1].z == a + hold_wait
    assert bench.block.missed_count == 2 and bench.block.no_grant


def test_stop_command():
    bench = released_bench()
    assert bench.write(bk.R_PERIOD, 50).pslverr == 0
    assert bench.write(bk.R_SCHED, bench.block.sched_word() | 1 << 24).pslverr == 0
    bench.inputs.ack = 1
    while not bench.block.busy:
        bench.cycle()
    # busy: taken without error
    out = bench.write(bk.R_CTRL, bk.CTRL_STOP | bk.KEYED)
    assert out.pslverr == 0 and bench.block.periodic == 0
    # locked: refused, WRITE_LOCKED, PERIODIC kept, CLEAR in the same write acts
    while bench.block.busy:
        bench.cycle()
    assert bench.write(bk.R_SCHED, bench.block.sched_word() | 1 << 24).pslverr == 0
    assert bench.write(bk.R_CTRL, bk.CTRL_LOCK | bk.KEYED).pslverr == 0
    out = bench.write(bk.R_CTRL, bk.CTRL_STOP | bk.CTRL_CLEAR | bk.KEYED)
    assert out.pslverr == 1 and bench.block.periodic == 1
    assert bench.block.flags['write_locked'] == 1 and bench.block.flags['end'] == 0
    # without the key: KEY_ERROR only
    out = bench.write(bk.R_CTRL, bk.CTRL_STOP)
    assert out.pslverr == 1 and bench.block.flags['key_error'] == 1
    assert bench.block.periodic == 1

def test_refused_request_sets_fault_noncrit():
    bench = released_bench()
    assert bench.write(bk.R_CTRL, bk.CTRL_CLEAR | bk.KEYED).pslverr == 0
    assert bench.block.flags['fault_noncrit'] == 0
    assert bench.write(bk.R_SCHED, 0x34).pslverr == 0
    # refused START: fault at its own edge, before the pin shows it
    out = bench.write(bk.R_CTRL, bk.CTRL_START | bk.KEYED)
    assert out.pslverr == 0 and out.fault_noncrit == 0
    assert bench.block.flags['fault_noncrit'] == 1 and bench.block.refused
    assert bench.cycle().fault_noncrit == 1
    # CLEAR in the refused START's write leaves the fault set
    out = bench.write(bk.R_CTRL, bk.CTRL_START | bk.CTRL_CLEAR | bk.KEYED)
    assert out.pslverr == 0 and bench.block.flags['fault_noncrit'] == 1
    assert bench.block.flags['end'] == 1
    assert bench.write(bk.R_CTRL, bk.CTRL_CLEAR | bk.KEYED).pslverr == 0
    assert bench.block.flags['fault_noncrit'] == 0
    # a timer request refused by the range check sets it too
    assert bench.write(bk.R_PERIOD, 20).pslverr == 0
    assert bench.write(bk.R_SCHED, 0x34 | 1 << 24).pslverr == 0
    while len(bench.block.schedules) < 4:
        bench.cycle()
    assert bench.block.schedules[-1].refused == bk.CAUSE_RANGE
    assert bench.block.flags['fault_noncrit'] == 1 and bench.block.flags['missed'] == 0


def test_timer_request_not_taken_sets_no_fault():
    bench = Bench()
    bench.inputs.por_go = 1
    bench.reset()
    assert bench.write(bk.R_CTRL, bk.CTRL_START | bk.KEYED).pslverr == 1
    bench.wait_release()
    assert bench.write(bk.R_CTRL, bk.CTRL_CLEAR | bk.KEYED).pslverr == 0
    assert bench.write(bk.R_PERIOD, 2).pslverr == 0
    assert bench.write(bk.R_SCHED, bench.block.sched_word() | 1 << 24).pslverr == 0
    while not bench.block.flags['missed']:
        bench.cycle()
    assert bench.block.busy and bench.block.flags['fault_noncrit'] == 0


def test_period_timer_from_reset():
    bench = Bench(config=5)
    bench.inputs.por_go = 1
    bench.reset()
    r = bench.r
    for _ in range(2 * 300 + 10):
        bench.cycle()
    requests = [s.request for s in bench.block.schedules[1:]]
    assert requests == [r + 1 + 300, r + 1 + 600]
