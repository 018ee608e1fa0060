# ============================================================================
# test_compress.py : compression runs of the model against the cube encoder
# ============================================================================
import random

import pytest

from lbistmodel import block as bk
from lbistmodel import tables
from lbistmodel.encode import Encoder
from lbistmodel.scenario import Scenario

ROWS = (1, 4, 5, 6)


def start_compression(config, **settings):
    sc = Scenario(config, 'compression')
    sc.reset()
    sc.write_settings(**settings)
    st = sc.settings()
    a = sc.start(mode=bk.MODE_COMPRESS)
    sc.tick()
    return sc, st, a


@pytest.mark.parametrize('config', ROWS)
def test_load_places_the_encoded_cube(config):
    """Words from the cube encoder, an independent symbolic model of the
    decompressor, leave the cube in the core after the model's load 1."""
    row = tables.row(config)
    rng = random.Random(config)
    sc, st, a = start_compression(config, n=1, i=min(15, row.i))
    lengths = sc.core.lengths
    encoder = Encoder(row, st.i, st.l, lengths)
    flops = list(sc.core.flops())
    for _ in range(20):
        cube = dict(((c, i), rng.getrandbits(1)) for c, i in rng.sample(flops, 10))
        words = encoder.encode(cube, rng)
        if words is not None:
            break
    assert words is not None
    sc.drive_loads(a, [words])
    # the last word's decision edge is the cycle after it
    sc.tick()
    run = sc.current_run()
    assert run.g is not None
    sc.run_to(run.g + 1)
    for (c, i), value in cube.items():
        assert sc.core.values[c][i] == value, (c, i)


@pytest.mark.parametrize('config', ROWS)
def test_gapless_stream_run_length_and_no_overrun(config):
    row = tables.row(config)
    rng = random.Random(config + 10)
    sc, st, a = start_compression(config, n=3)
    loads = [[rng.getrandbits(row.e) for _ in range(st.i + st.l)] for _ in range(st.n + 1)]
    sc.drive_loads(a, loads)
    done = sc.wait_done()
    run = sc.last_run()
    assert done - a == bk.run_length(st.n, st.l, 1, st.s, st.p) + (st.n + 1) * st.i
    assert run.dropped == []
    assert run.signature == (0, 0)
    status = sc.read(0x04)
    assert (status >> 19) & 1 == 0 and (status >> 2) & 3 == 0 and (status >> 6) & 1 == 1
    # one compactor word per shift word of loads 2 on, in cycle w + 4
    shift_words = [e for k, e in run.shift_edges if k >= 2]
    assert [c for c, _, _ in sc.ch_out_log if c > a] == [e + 3 for e in shift_words]


def test_gaps_and_dropped_words():
    row = tables.row(4)
    rng = random.Random(5)
    sc, st, a = start_compression(4, n=2)
    loads = [[rng.getrandbits(row.e) for _ in range(st.i + st.l)] for _ in range(st.n + 1)]
    sc.drive_loads(a, loads, gaps=lambda load, index: rng.choice((0, 0, 1, 3)))
    done = sc.wait_done()
    run = sc.last_run()
    assert run.dropped == []
    assert len(run.g_list) == st.n + 1
    # a word in the entry is dropped and sets OVERRUN
    sc2, st2, a2 = start_compression(4, n=1)
    sc2.set_channel(1, 1)
    sc2.tick()
    sc2.set_channel(0, 0)
    sc2.idle(3)
    assert sc2.current_run().dropped == [a2 + 3]
    assert (sc2.read(0x04) >> 19) & 1 == 1
