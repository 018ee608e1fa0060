# ============================================================================
# scenarios_field.py : field requests, hold handshake and period timer
# ============================================================================
from stcmodel import block as bk
from stcmodel.scenario import ScenarioError
from stcmodel.steps import boot, field, settle, table, want_results

T_TEST = 200


def _want(condition, text):
    if not condition:
        raise ScenarioError(text)


def _timer_on(sc, period):
    sc.write(bk.R_PERIOD, period)
    sc.write_sched(periodic=1)
    return sc.last_access


# ----------------------------------------------------------------------------
# START
# ----------------------------------------------------------------------------
def start_keyed(sc):
    """Keyed START runs the row's field range; START without the key, with
    a wrong key and with partial strobes does nothing; the keyless writes set
    KEY_ERROR and fault_noncrit, which CLEAR clears."""
    boot(sc)
    sched = field(sc)
    _want(sched.go is not None and sched.z is not None, 'keyed START ran no schedule')
    sc.read_results()
    sc.status(field=1, done=1, pass_=1, key_error=0)
    sc.ctrl(bk.CTRL_START, key=False, err=1)
    sc.status(busy=0, key_error=1, fault_noncrit=1)
    sc.write(bk.R_CTRL, bk.CTRL_START | 0xC35B << 16, err=1)
    sc.write(bk.R_CTRL, bk.CTRL_CLEAR | bk.KEYED, strb=0x7, err=1)
    sc.status(busy=0, key_error=1, fault_noncrit=1)
    sc.clear()
    sc.status(key_error=0, fault_noncrit=0, end=0)
    sc.write(bk.R_CTRL, bk.CTRL_START | bk.KEYED, strb=0xE, err=1)
    sc.write(bk.R_CTRL, bk.CTRL_START, strb=0x3, err=1)
    sc.status(busy=0, key_error=0)
    _want(len(sc.block.schedules) == 2, 'a refused write started a schedule')
    sc.read(bk.R_COUNTS, want=1)
    sc.finish()


def start_before_release(sc):
    """por_go low after reset: START is ignored with pslverr and
    START_IGNORED, a setting write gets WRITE_LOCKED; por_go raised late
    runs the power-on schedule, and START works after sys_release."""
    for j in range(sc.ne):
        sc.setup_engine(j, run=30 + 3 * j)
    sc.reset(por=0)
    sc.status(released=0, busy=0)
    sc.start(err=1)
    sc.write(bk.R_PERIOD, 77, err=1)
    sc.status(start_ignored=1, write_locked=1, busy=0, released=0)
    sc.read(bk.R_PERIOD)
    sc.idle(30)
    sc.set_por(1)
    sc.until(lambda: sc.block.sched is not None, 100, 'power-on request')
    sched = sc.wait_end()
    _want(sched.kind == 'por' and sched.passed, 'late por_go ran no passing schedule')
    sc.status(released=1, start_ignored=1)
    sc.set_por(0)
    sc.idle(5)
    sc.set_por(1)
    sc.idle(10)
    _want(len(sc.block.schedules) == 1, 'a second por_go edge was taken')
    sched = field(sc)
    sc.read_results()
    sc.finish()


def start_while_busy(sc):
    """START during a field schedule and during the power-on schedule gets
    pslverr and START_IGNORED and leaves the schedule alone."""
    for j in range(sc.ne):
        sc.setup_engine(j, run=30 + 3 * j)
    sc.reset(por=1)
    sc.idle(20)
    sc.start(err=1)
    sc.wait_end()
    sc.status(start_ignored=1, released=1)
    sc.clear()
    a = sc.start()
    sched = sc.block.sched
    sc.idle(15)
    sc.start(err=1)
    sc.wait_end()
    _want(sched.request == a and sched.passed, 'the running schedule was disturbed')
    sc.status(start_ignored=1, field=1)
    sc.finish()


# ----------------------------------------------------------------------------
# Range check
# ----------------------------------------------------------------------------
def refusal_causes(sc):
    """Every refusal cause, the lowest code when several apply, and a long
    enough timeout reached through SHIFT. A refused request ends at a with
    DONE, REFUSED, END and fault_noncrit, BUSY clear and RESULTS kept. A
    CLEAR in the refused START's own write leaves END and the fault set."""
    boot(sc)
    field(sc)
    cases = []

    def refused(cause):
        results = sc.block.results_word()
        a = sc.start()
        sched = sc.block.schedules[-1]
        _want(sched.request == a and sched.refused == cause,
              'request at %d: cause %s, scenario wants %d' % (a, sched.refused, cause))
        sc.status(busy=0, done=1, refused=1, pass_=0, field=1, end=1, cause=cause,
                  fault_noncrit=1, fault_crit=0)
        sc.read(bk.R_RESULTS, want=results)
        sc.clear()
        sc.status(end=0, fault_noncrit=0)
        cases.append(cause)

    sc.status(fault_noncrit=0, fault_crit=0)
    sc.write_sched(first=4, last=3)
    refused(bk.CAUSE_RANGE)
    sc.ctrl(bk.CTRL_START | bk.CTRL_CLEAR, err=0)
    _want(sc.block.schedules[-1].request == sc.last_access, 'START with CLEAR not taken')
    sc.status(refused=1, cause=bk.CAUSE_RANGE, end=1, fault_noncrit=1)
    sc.clear()
    sc.write(bk.R_HOLD_WAIT, 0)
    refused(bk.CAUSE_RANGE)
    sc.write_sched(first=3, last=4)
    refused(bk.CAUSE_NO_WAIT)
    sc.write(bk.R_HOLD_WAIT, 20)
    sc.write_step(4, 0, T_TEST)
    refused(bk.CAUSE_NO_ENGINE)
    sc.write_step(4, 0xFFF0, T_TEST)
    sc.read(bk.R_STEP0 + 16, want=T_TEST << 16)
    refused(bk.CAUSE_NO_ENGINE)
    sc.write_step(3, 0x1, 11)
    refused(bk.CAUSE_NO_ENGINE)
    sc.write_step(4, 0x6, T_TEST)
    refused(bk.CAUSE_SHORT)
    sc.write_step(3, 0x1, 12)
    sched = field(sc)
    _want(sched.go is not None, 'timeout of ACCEPT + G refused')
    sc.write_step(3, 0x1, 1)
    refused(bk.CAUSE_SHORT)
    sc.write_sched(shift=3)
    refused(bk.CAUSE_SHORT)
    sc.write_sched(shift=4)
    sched = field(sc)
    _want(sched.go is not None and not sched.refused, 'SHIFT 4 did not lengthen the timeout')
    sc.read(bk.R_COUNTS)
    sc.note('causes checked: %s' % cases)
    sc.finish()


def refusal_timer_locked(sc):
    """A bad range left under LOCK with PERIODIC set: every timer request is
    taken and refused with REFUSED, CAUSE RANGE and fault_noncrit, MISSED
    stays clear, STOP is refused, and a CLEAR at a request edge leaves the
    fault set while a CLEAR between requests clears it."""
    boot(sc)
    sc.write_sched(first=4, last=3)
    _timer_on(sc, 60)
    sc.ctrl(bk.CTRL_LOCK, err=0)
    sc.ctrl(bk.CTRL_STOP, err=1)
    sc.clear()
    sc.status(locked=1, fault_noncrit=0, end=0)
    sc.until(lambda: len(sc.block.schedules) >= 2, 200, 'first timer request')
    sched = sc.block.schedules[-1]
    _want(sched.refused == bk.CAUSE_RANGE, 'timer request not refused')
    sc.status(busy=0, done=1, refused=1, cause=bk.CAUSE_RANGE, end=1, fault_noncrit=1,
              fault_crit=0, missed=0)
    sc.clear()
    sc.status(end=0, fault_noncrit=0)
    edge = sc.block.timer_next
    sc.clear(at=edge)
    _want(sc.block.schedules[-1].request == edge, 'no refused request at the CLEAR edge')
    sc.status(refused=1, end=1, fault_noncrit=1, missed=0)
    sc.clear()
    sc.status(end=0, fault_noncrit=0)
    count = len(sc.block.schedules)
    sc.until(lambda: len(sc.block.schedules) > count, 200, 'next timer request')
    sc.status(refused=1, fault_noncrit=1, fault_crit=0, missed=0, locked=1)
    sc.read(bk.R_COUNTS, want=0)
    sc.read(bk.R_SCHED)
    sc.finish()


# ----------------------------------------------------------------------------
# Hold handshake
# ----------------------------------------------------------------------------
def hold_not_granted(sc):
    """No grant: the window is missed at a + HOLD_WAIT with NO_GRANT,
    MISSED, fault_noncrit and sys_hold_req falling. A grant seen exactly at
    a + HOLD_WAIT wins, one seen an edge later does not."""
    boot(sc)
    sc.set_ack(0)
    hold_wait = sc.block.hold_wait
    a = sc.start()
    sched = sc.block.sched
    sc.wait_end()
    _want(sched.missed and sched.z == a + hold_wait and sched.hold_rise == a + 1,
          'window not missed at a + HOLD_WAIT')
    sc.read_results()
    sc.status(no_grant=1, missed=1, fault_noncrit=1, done=1, pass_=0, busy=0, end=1)
    sc.clear()
    for late, granted in ((0, True), (1, False)):
        a = sc.start()
        sched = sc.block.sched
        sc.run_to(a + hold_wait - 3 + late)
        sc.set_ack(1)
        sc.until(lambda: sched.z is not None or sched.go is not None, 100, 'grant or miss')
        _want((sched.go == a + hold_wait) == granted, 'grant at a + HOLD_WAIT + %d' % late)
        if granted:
            sc.until(lambda: not sc.block.hold_req, 400, 'request fall')
        sc.idle(2)
        sc.set_ack(0)
        sc.wait_end()
        sc.read_results()
        sc.clear()
        sc.idle(6)
    sc.finish()


def hold_stale_ack(sc):
    """SR2: the acknowledge of a schedule still high at the next START (ack
    released 30 cycles after the request falls): sys_hold_req stays low
    until the ack is seen low, and no start rises before a fresh grant."""
    boot(sc)
    sc.write(bk.R_HOLD_WAIT, 60)
    sc.set_system(grant=3, release=30)
    field(sc)
    sched = field(sc)
    _want(sched.hold_rise is not None and sched.hold_rise > sched.request + 20,
          'request rose while the old ack was high')
    _want(sched.passed, 'the second schedule did not pass')
    sc.read(bk.R_COUNTS, want=2)
    sc.set_system(grant=3, release=80)
    field(sc)
    sched = field(sc)
    _want(sched.missed and sched.hold_rise is None, 'a stale ack was taken for a grant')
    sc.status(no_grant=1, missed=1)
    sc.read(bk.R_COUNTS)
    sc.finish()


def hold_ack_drop(sc):
    """The system drops sys_hold_ack mid-schedule: ACK_DROP is set and the
    schedule runs on to its end."""
    boot(sc)
    sc.set_system(grant=2, release=2, drop_after=25)
    sched = field(sc)
    _want(sched.passed, 'the schedule did not run on after the drop')
    sc.status(ack_drop=1, pass_=1)
    sc.clear()
    sc.set_system(grant=2, release=2)
    field(sc)
    sc.status(ack_drop=0)
    sc.finish()


# ----------------------------------------------------------------------------
# Period timer
# ----------------------------------------------------------------------------
def timer_period_one(sc):
    """PERIOD 1: a request at every edge. Requests during a schedule are
    missed, the request after its end meets the old acknowledge (SR2), and
    every setting write is refused at a taken request."""
    boot(sc)
    sc.set_system(grant=2, release=6)
    sc.write_sched(end_ie=1, missed_ie=1)
    e0 = _timer_on(sc, 1)
    _want(sc.block.timer_next == e0 + 1 or sc.block.schedules[-1].request == e0 + 1,
          'first request not at e0 + 1')
    sc.until(lambda: len(sc.block.schedules) >= 4, 20000, 'four schedules')
    sc.write(bk.R_HOLD_WAIT, 30, err=1)
    sc.read_results()
    sc.status(missed=1, write_locked=1)
    for sched in sc.block.schedules[2:]:
        _want(sched.hold_rise is None or sched.hold_rise > sched.request + 1,
              'request rose with the old ack seen high')
    sc.finish()


def timer_period_large(sc):
    """Requests exactly every PERIOD cycles whatever the schedules take; a
    new PERIOD acts from the next request; a write that leaves PERIODIC at
    1 keeps the timer, a write that clears it stops it, and setting it again
    restarts from that edge."""
    boot(sc)
    e0 = _timer_on(sc, 400)
    requests = []
    sc.until(lambda: len(sc.block.schedules) >= 3, 4000, 'first requests')
    requests = [s.request for s in sc.block.schedules[1:]]
    _want(requests == [e0 + 400, e0 + 800], 'requests at %s' % requests)
    sc.wait_end()
    sc.write(bk.R_PERIOD, 250)
    sc.write_sched(periodic=1, end_ie=1)
    sc.until(lambda: len(sc.block.schedules) >= 5, 4000, 'later requests')
    requests = [s.request for s in sc.block.schedules[1:]]
    _want(requests[2:] == [e0 + 1200, e0 + 1450], 'new PERIOD at %s' % requests)
    sc.wait_end()
    sc.write_sched(periodic=0)
    stop = sc.last_access
    sc.idle(600)
    _want(len(sc.block.schedules) == 5, 'the timer ran on after PERIODIC cleared')
    sc.write(bk.R_PERIOD, 0x180)
    restart = _timer_on(sc, 300)
    sc.until(lambda: len(sc.block.schedules) >= 6, 2000, 'restart')
    _want(sc.block.schedules[-1].request == restart + 300, 'restart not from the write edge')
    sc.note('stopped at %d, restarted at %d' % (stop, restart))
    sc.read(bk.R_COUNTS)
    sc.finish()


def timer_while_busy(sc):
    """Timer requests during a long schedule are missed: MISSED counts each,
    the flag sets, and irq follows MISSED_IE."""
    boot(sc)
    table(sc, [(0x1, T_TEST, 0, 0), (0x2, T_TEST, 0, 0), (0x4, T_TEST, 0, 0)])
    sc.program(0, run=150)
    sc.program(1, run=150)
    sc.program(2, run=150)
    sc.write_sched(missed_ie=1)
    _timer_on(sc, 60)
    sc.until(lambda: len(sc.block.schedules) >= 2, 400, 'timer request')
    sc.wait_end()
    sc.read(bk.R_COUNTS)
    sc.status(missed=1)
    sc.clear()
    sc.idle(100)
    sc.read(bk.R_COUNTS)
    sc.status()
    sc.finish()


def timer_meets_write(sc):
    """A setting write at the edge of a taken timer request gets pslverr and
    WRITE_LOCKED; the same write one edge before and after is taken. The
    field range is refused, so the requests leave BUSY clear."""
    boot(sc)
    sc.write_sched(first=4, last=3)
    e0 = _timer_on(sc, 40)
    for offset, err in ((-1, 0), (0, 1), (1, 0)):
        edge = sc.block.timer_next
        if edge < sc.now + 2:
            edge += 40
        sc.write_at(edge + offset, bk.R_HOLD_WAIT, 50 + offset, err=err)
        sc.status(write_locked=err)
        sc.clear()
    sc.read(bk.R_HOLD_WAIT)
    sc.note('timer from %d' % e0)
    sc.finish()


def start_meets_timer(sc):
    """START and a timer request at one edge: one request, one schedule, no
    START_IGNORED and no MISSED."""
    boot(sc)
    _timer_on(sc, 300)
    edge = sc.block.timer_next
    a = sc.start(at=edge)
    sched = sc.block.sched
    _want(sched.request == a and sc.block.missed_count == 0, 'START and timer did not join')
    sc.wait_end()
    sc.status(start_ignored=0, missed=0)
    sc.read(bk.R_COUNTS, want=1)
    sc.write_sched(periodic=0)
    sc.finish()


# ----------------------------------------------------------------------------
# Faults, CLEAR and irq
# ----------------------------------------------------------------------------
def clear_meets_fault(sc):
    """CLEAR at the edge at which a step's fault, END and a missed window
    set them: each stays set. CLEAR at any other edge clears."""
    boot(sc)
    table(sc, [(0x1, T_TEST, 1, 0), (0x2, T_TEST, 0, 0)])
    sc.program(0, pass_=0)
    sc.program(1, pass_=0)
    sc.start()
    sched = sc.block.sched
    f = sc.peek(lambda probe: len(probe.block.sched.steps) > 0 and
                probe.block.sched.steps[0].end is not None) - 1
    sc.clear(at=f)
    sc.status(fault_crit=1, fault_noncrit=0)
    z = sc.peek(lambda probe: probe.block.sched.z is not None) - 1
    sc.clear(at=z)
    _want(sched.z == z, 'END edge moved')
    sc.status(end=1, fault_noncrit=1, fault_crit=0)
    sc.clear()
    sc.status(end=0, fault_noncrit=0)
    settle(sc)
    sc.set_ack(0)
    a = sc.start()
    sc.clear(at=a + sc.block.hold_wait)
    sc.status(missed=1, fault_noncrit=1, end=1, no_grant=1)
    sc.finish()


def irq_enables(sc):
    """irq follows END and END_IE, MISSED and MISSED_IE, from the edge at
    which a flag or an enable changes."""
    boot(sc)
    sc.write_sched(end_ie=1)
    sc.write_sched(end_ie=0)
    sc.clear()
    field(sc)
    sc.write_sched(end_ie=1)
    sc.clear()
    sc.set_ack(0)
    sc.start()
    sc.wait_end()
    sc.write_sched(missed_ie=1, end_ie=0)
    sc.write_sched(missed_ie=0)
    sc.write_sched(missed_ie=1)
    sc.clear()
    sc.finish()


# ----------------------------------------------------------------------------
# Rows with their own reset settings
# ----------------------------------------------------------------------------
def timer_from_reset(sc):
    """TIMER row: PERIODIC resets to 1, so requests fall at r + 1 + 300 n
    from the reset release; a request before sys_release is missed."""
    for j in range(sc.ne):
        sc.setup_engine(j, run=30 + 3 * j)
    sc.reset(por=0)
    r = sc.r
    sc.run_to(r + 290)
    sc.set_por(1)
    sc.until(lambda: len(sc.block.schedules) >= 2, 1200, 'a timer request')
    requests = [s.request for s in sc.block.schedules]
    _want(requests[1] == r + 1 + 600, 'timer request at %d, r = %d' % (requests[1], r))
    sc.wait_end()
    sc.read(bk.R_COUNTS, want=1 | 1 << 16)
    sc.status(missed=1, fault_noncrit=0)
    sc.finish()


def minimal_field(sc):
    """MINIMAL row: one engine, field schedules passing, failing and timing
    out on the row's own steps."""
    boot(sc)
    field(sc)
    sc.program(0, pass_=0)
    field(sc)
    sc.program(0, run=200)
    field(sc)
    sc.read_results()
    sc.status(fault_noncrit=1, fault_crit=0)
    sc.finish()


def counts_saturate(sc):
    """MISSED stops at 0xFFFF: PERIOD 1 during a schedule of more than
    65,535 cycles misses a request at every edge. Windows missed later with
    no grant add two at the limit, and MISSED stays there."""
    boot(sc)
    sc.write_step(5, 0x1, 4095)
    sc.write(bk.R_PERIOD, 1)
    sc.program(0, run=70000)
    sc.write_sched(first=5, last=5, shift=5, periodic=1)
    sc.until(lambda: sc.block.missed_count == 0xFFFF, 80000, 'MISSED at its limit')
    sc.idle(20)
    sc.read(bk.R_COUNTS, want=1 | 0xFFFF << 16)
    sc.wait_end(100000)
    sc.read(bk.R_COUNTS)
    sc.read_results()
    sc.set_ack(0)
    count = len(sc.block.schedules)
    sc.until(lambda: len(sc.block.schedules) >= count + 3, 400, 'windows without a grant')
    _want(all(s.missed for s in sc.block.schedules[count:-1]), 'windows not missed')
    _want(sc.block.missed_count == 0xFFFF, 'MISSED left its limit')
    sc.read(bk.R_COUNTS)
    sc.finish()


def _missed_window_counts_two(sc):
    """Run to the end of the next missed window and require that its edge
    adds two to MISSED. Returns the window's schedule."""
    index = len(sc.block.schedules)
    if sc.block.busy:
        index -= 1
    z = sc.peek(lambda probe: len(probe.block.schedules) > index and
                probe.block.schedules[index].z is not None, 2000, 'window end') - 1
    sc.run_to(z - 1)
    before = sc.block.missed_count
    sc.run_to(z)
    sched = sc.block.schedules[index]
    _want(sched.missed and sched.z == z, 'window at %d not missed' % sched.request)
    _want(sc.block.missed_count == before + 2,
          'MISSED moved from %d to %d at the window end %d' % (before, sc.block.missed_count, z))
    return sched


def missed_meets_timer(sc):
    """No grant, with PERIOD dividing HOLD_WAIT: every window is missed at
    an edge at which a timer request is also not taken, and MISSED counts
    that edge two. PERIOD 5 and HOLD_WAIT 10 miss three a window, PERIOD 1
    misses HOLD_WAIT + 1."""
    boot(sc)
    sc.set_ack(0)
    sc.write(bk.R_HOLD_WAIT, 10)
    for period, per_window in ((5, 3), (1, 11)):
        sc.write(bk.R_PERIOD, period)
        sc.write_sched(periodic=1)
        first = len(sc.block.schedules)
        sc.until(lambda: len(sc.block.schedules) > first, 200, 'first window')
        start_count = sc.block.missed_count
        windows = [_missed_window_counts_two(sc) for _ in range(3)]
        _want(sc.block.missed_count == start_count + 3 * per_window,
              'PERIOD %d: MISSED moved by %d over three windows'
              % (period, sc.block.missed_count - start_count))
        _want(all(w.request == windows[0].request + n * (10 + period)
                  for n, w in enumerate(windows)), 'windows not one request apart')
        if period == 5:
            sc.write_at(windows[-1].z + 2, bk.R_SCHED, sc.block.sched_word() & ~(1 << 24), err=0)
        sc.read(bk.R_COUNTS)
        sc.status(missed=1, fault_noncrit=1)
    sc.read_results()
    sc.finish()


# ----------------------------------------------------------------------------
# STOP
# ----------------------------------------------------------------------------
def _timer_missed_at(sc, edge):
    return any(t == edge and text == 'timer request missed' for t, text in sc.block.events)


def _no_request_after(sc, count, cycles):
    sc.idle(cycles)
    _want(len(sc.block.schedules) == count, 'a timer request after STOP')


def stop_period_one(sc):
    """PERIOD 1 keeps a chain of field schedules running, so every setting
    write meets a taken request. STOP while BUSY gets no error, clears
    PERIODIC, and the request at its edge is still missed. STOP at the edge
    of a taken request lets that schedule run. No request follows either
    STOP, and a setting write is then taken."""
    boot(sc)
    sc.set_system(grant=2, release=6)
    sc.write_sched(missed_ie=1)
    _timer_on(sc, 1)
    sc.until(lambda: len(sc.block.schedules) >= 3 and sc.block.busy, 20000, 'timer chain')
    sc.write(bk.R_HOLD_WAIT, 30, err=1)
    sc.ctrl(bk.CTRL_STOP, err=0)
    x = sc.last_access
    _want(sc.block.periodic == 0 and _timer_missed_at(sc, x), 'request at the STOP edge not missed')
    count = len(sc.block.schedules)
    sc.read(bk.R_SCHED)
    sc.wait_end()
    _no_request_after(sc, count, 40)
    sc.write(bk.R_HOLD_WAIT, 30, err=0)
    sc.read(bk.R_COUNTS)
    sc.status(missed=1, write_locked=1, busy=0)
    sc.clear()

    _timer_on(sc, 1)
    sc.until(lambda: len(sc.block.schedules) >= count + 2 and sc.block.busy, 20000, 'chain')
    index = len(sc.block.schedules) - 1
    z = sc.peek(lambda probe: probe.block.schedules[index].z is not None) - 1
    sc.ctrl(bk.CTRL_STOP, at=z + 1, err=0)
    sched = sc.block.schedules[-1]
    _want(sched.request == z + 1 and sc.block.busy, 'request at the STOP edge not taken')
    sc.wait_end()
    _want(sched.passed, 'schedule taken at the STOP edge did not pass')
    _no_request_after(sc, index + 2, 40)
    sc.write(bk.R_PERIOD, 500, err=0)
    sc.read(bk.R_SCHED)
    sc.read_results()
    sc.status(write_locked=0)
    sc.finish()


def stop_locked(sc):
    """STOP while LOCKED gets pslverr, sets WRITE_LOCKED and leaves PERIODIC
    set, and its other command bits act: CLEAR clears the other flags, ABORT
    ends a schedule and START takes a request. With a START that is not
    taken, both START_IGNORED and WRITE_LOCKED set. STOP without the key
    sets KEY_ERROR."""
    boot(sc)
    _timer_on(sc, 300)
    sc.ctrl(bk.CTRL_LOCK, err=0)
    sc.ctrl(bk.CTRL_STOP, err=1)
    _want(sc.block.periodic == 1, 'STOP acted while locked')
    sc.read(bk.R_SCHED)
    sc.status(locked=1, write_locked=1, end=1)
    sc.ctrl(bk.CTRL_STOP | bk.CTRL_CLEAR, err=1)
    sc.status(locked=1, write_locked=1, end=0)
    sc.clear()
    sc.until(lambda: len(sc.block.schedules) >= 2 and sc.block.busy, 1000, 'timer request')
    sc.ctrl(bk.CTRL_STOP | bk.CTRL_START, err=1)
    sc.status(start_ignored=1, write_locked=1, busy=1)
    sc.clear()
    sc.idle(4)
    sc.ctrl(bk.CTRL_STOP | bk.CTRL_ABORT, err=1)
    sched = sc.block.sched
    sc.wait_end()
    _want(sched.aborted, 'ABORT with STOP did not act while locked')
    sc.status(aborted=1, write_locked=1)
    sc.clear()
    count = len(sc.block.schedules)
    sc.ctrl(bk.CTRL_STOP | bk.CTRL_START, err=1)
    _want(len(sc.block.schedules) == count + 1 and sc.block.busy, 'START with STOP not taken')
    sc.wait_end()
    sc.status(start_ignored=0, write_locked=1, pass_=1)
    sc.ctrl(bk.CTRL_STOP, key=False, err=1)
    sc.status(key_error=1, fault_noncrit=1)
    count = len(sc.block.schedules)
    sc.until(lambda: len(sc.block.schedules) > count, 1000, 'timer request after STOP')
    sc.wait_end()
    sc.read(bk.R_SCHED)
    sc.read(bk.R_COUNTS)
    sc.finish()


def stop_with_start(sc):
    """START and STOP in one write: idle, the START runs and the timer
    stops; busy, the START is ignored with pslverr and the STOP acts; at the
    edge of a taken timer request, the two join into one schedule and the
    timer stops after it. STOP written with LOCK is taken."""
    boot(sc)
    _timer_on(sc, 400)
    sc.ctrl(bk.CTRL_START | bk.CTRL_STOP, err=0)
    sched = sc.block.sched
    _want(sched.request == sc.last_access and sc.block.periodic == 0, 'idle START with STOP')
    sc.wait_end()
    _no_request_after(sc, 2, 500)

    _timer_on(sc, 400)
    sc.start()
    sc.idle(10)
    sc.ctrl(bk.CTRL_START | bk.CTRL_STOP, err=1)
    _want(sc.block.periodic == 0, 'STOP with an ignored START did not act')
    sc.status(start_ignored=1, busy=1, write_locked=0)
    sc.wait_end()
    _no_request_after(sc, 3, 500)
    sc.clear()

    _timer_on(sc, 300)
    edge = sc.block.timer_next
    missed = sc.block.missed_count
    sc.ctrl(bk.CTRL_START | bk.CTRL_STOP, at=edge, err=0)
    sched = sc.block.sched
    _want(sched.request == edge and sc.block.missed_count == missed, 'START and timer did not join')
    sc.wait_end()
    _no_request_after(sc, 4, 400)
    sc.read(bk.R_SCHED)
    sc.read(bk.R_COUNTS)
    sc.status(start_ignored=0, missed=0)

    # LOCK written with STOP acts from the edge, so the STOP is taken
    _timer_on(sc, 300)
    sc.ctrl(bk.CTRL_LOCK | bk.CTRL_STOP, err=0)
    _want(sc.block.periodic == 0 and sc.block.locked, 'STOP with LOCK refused')
    _no_request_after(sc, 4, 400)
    sc.read(bk.R_SCHED)
    sc.status(locked=1, write_locked=0)
    sc.finish()


def stop_idle(sc):
    """STOP while idle with PERIODIC already 0 changes nothing and gets no
    error; a later SCHED write still starts the timer, and STOP then stops
    it."""
    boot(sc)
    sched_word = sc.read(bk.R_SCHED)
    sc.ctrl(bk.CTRL_STOP, err=0)
    sc.read(bk.R_SCHED, want=sched_word)
    sc.status(busy=0, write_locked=0, start_ignored=0, key_error=0, end=1)
    e0 = _timer_on(sc, 200)
    sc.until(lambda: len(sc.block.schedules) >= 2, 400, 'timer request')
    _want(sc.block.schedules[-1].request == e0 + 200, 'timer not started by SCHED after STOP')
    sc.wait_end()
    sc.ctrl(bk.CTRL_STOP, err=0)
    _no_request_after(sc, 2, 400)
    sc.read(bk.R_SCHED)
    sc.read(bk.R_COUNTS, want=1)
    sc.finish()


def stop_before_release(sc):
    """TIMER row: PERIODIC resets to 1. STOP before sys_release is taken
    without error, so no request is made or missed, and the power-on
    schedule still runs when por_go rises."""
    for j in range(sc.ne):
        sc.setup_engine(j, run=30 + 3 * j)
    sc.reset(por=0)
    r = sc.r
    sc.run_to(r + 100)
    sc.ctrl(bk.CTRL_STOP, err=0)
    sc.status(released=0, busy=0, write_locked=0)
    sc.read(bk.R_SCHED)
    sc.run_to(r + 700)
    _want(not sc.block.schedules and sc.block.missed_count == 0, 'timer ran after STOP')
    sc.set_por(1)
    sched = sc.wait_end()
    _want(sched.kind == 'por' and sched.passed, 'power-on schedule after STOP')
    _no_request_after(sc, 1, 400)
    sc.read(bk.R_COUNTS, want=0)
    sc.status(released=1, missed=0)
    sc.finish()
