# ============================================================================
# test_schedule_length.py : z = go + sum(G + D_k) + 1 on random tables
# ============================================================================
import os
import random
import sys

import pytest

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from stcmodel import block as bk  # noqa: E402
from stcmodel.block import Block, Inputs  # noqa: E402
from stcmodel.engine import Engine, EngineSetup, Program, System  # noqa: E402
from stcmodel.tables import Entry, Row  # noqa: E402

TRIALS = 200
POR_RUN = 20


def random_row(rng):
    ne = rng.randint(1, 6)
    g = rng.randint(4, 12)
    accept = rng.randint(8, 20)
    table = [0] * 16
    table[0] = Entry((1 << ne) - 1, 400, 1, 0).pack()
    steps = rng.randint(1, 5)
    for k in range(1, steps + 1):
        mask = rng.randint(1, (1 << ne) - 1)
        table[k] = Entry(mask, rng.randint(accept + g, 300), rng.randint(0, 1), 0).pack()
    sched = 1 | steps << 4 | 0 << 8 | 0 << 12
    row = Row(config=99, name='RANDOM', ne=ne, g=g, accept=accept, slowest=1, latency=3,
              table=table, sched=sched, period=1000, hold_wait=50)
    assert row.limits_ok()
    return row


def random_program(rng, accept):
    kind = rng.choice('AAAARP')
    if kind == 'A':
        lat = rng.randint(0, accept - 4)
        run = rng.randint(max(1, accept - 3 - lat), 350)
        return Program('A', lat, run, rng.randint(0, 1), rng.randint(0, 1), 1)
    if kind == 'P':
        lat = rng.randint(0, accept - 5)
        width = rng.randint(1, accept - 4 - lat)
        return Program('P', lat, 1, 1, 0, width)
    return Program('R', 1, 1, 1, 0, 1)


def predict(row, go, steps, programs):
    """Outcomes and z of a schedule whose steps all run, from the engine
    programs alone. Engine j takes the programs of the steps naming it in
    step order, one at each start rise; a hung engine sees no rise. Every
    engine has ended a run before the schedule (done high), as after the
    power-on schedule."""
    g, accept = row.g, row.accept
    queues = dict((j, [programs[k][j] for k in steps if j in programs[k]])
                  for j in range(row.ne))
    rise_seen = dict((j, -1) for j in range(row.ne))
    hung = dict((j, 0) for j in range(row.ne))
    s = go + g
    total = 0
    outcomes = []
    for k in steps:
        entry = row.entry(k)
        t = entry.timeout
        times = {}
        codes = {}
        for j in range(row.ne):
            if not entry.engines >> j & 1:
                continue
            if hung[j] and rise_seen[j] >= s:
                codes[j], times[j] = bk.OUT_HUNG, 0
                continue
            hung[j] = 0
            program = queues[j].pop(0)
            if program.kind in 'RP':
                codes[j], times[j] = bk.OUT_REFUSED, accept
                continue
            # done falls at s + 1 + lat and rises at edge u; D rises at u + 3
            u = s + 1 + program.lat + program.run
            o = u + 4
            if o >= s + t:
                codes[j], times[j] = bk.OUT_TIMEOUT, t
                hung[j] = int(u + 1 > s + t - 2)
            else:
                codes[j] = bk.OUT_PASS if program.pass_ else bk.OUT_FAIL
                times[j] = o - s
            rise_seen[j] = u + 3
        d = t if bk.OUT_TIMEOUT in codes.values() else max(times.values())
        outcomes.append(codes)
        total += g + d
        s = s + d + g
    return go + total + 1, outcomes


def run_trial(seed):
    rng = random.Random(seed)
    row = random_row(rng)
    block = Block(row)
    engines = [Engine(j, EngineSetup(default=Program('A', 1, POR_RUN, 1, 0, 1)))
               for j in range(row.ne)]
    system = System()
    steps = list(range(row.field_first, row.field_last + 1))
    programs = {}
    for k in steps:
        programs[k] = {}
        for j in range(row.ne):
            if row.entry(k).engines >> j & 1:
                programs[k][j] = random_program(rng, row.accept)
    inputs = Inputs(rst_n=0, por_go=1)
    start_edge = None
    queued = False
    for t in range(1, 20000):
        inputs.rst_n = int(t > 3)
        inputs.done = sum(e.done << e.index for e in engines)
        inputs.pass_ = sum(e.pass_ << e.index for e in engines)
        inputs.apb = None
        if block.released and start_edge is None and not block.busy:
            start_edge = t
            inputs.apb = (1, bk.R_CTRL, bk.KEYED | bk.CTRL_START, 0xF)
        if start_edge is not None and not queued:
            # programs are queued in step order once the power-on runs are over
            queued = True
            for k in steps:
                for j, program in programs[k].items():
                    engines[j].add(program)
        out = block.cycle(inputs)
        for engine in engines:
            engine.edge(t, out.eng_start >> engine.index & 1, 1)
        inputs.ack = system.edge(t, out.sys_hold_req)
        if len(block.schedules) == 2 and block.schedules[1].z is not None:
            break
    por, sched = block.schedules
    return row, por, sched, programs, steps


@pytest.mark.parametrize('seed', range(TRIALS))
def test_random_schedule_length(seed):
    row, por, sched, programs, steps = run_trial(seed)
    # power-on: every engine fresh, accepted at once, lat 1 and run POR_RUN
    assert por.z == por.go + row.g + (1 + POR_RUN + 5) + 1
    assert sched.go is not None and sched.z is not None
    z, outcomes = predict(row, sched.go, steps, programs)
    got = [dict((j, item[0]) for j, item in step.outcomes.items()) for step in sched.steps]
    assert got == outcomes
    assert sched.z == z


def test_trials_reach_every_kind():
    """The random tables give every outcome kind somewhere."""
    seen = set()
    for seed in range(TRIALS):
        _, _, sched, _, _ = run_trial(seed)
        for step in sched.steps:
            seen.update(item[0] for item in step.outcomes.values())
    assert {bk.OUT_PASS, bk.OUT_FAIL, bk.OUT_REFUSED, bk.OUT_TIMEOUT, bk.OUT_HUNG} <= seen
