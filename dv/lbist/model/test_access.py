# ============================================================================
# test_access.py : access unit, start, abort and reset against the map
# ============================================================================
import pytest

from lbistmodel import block as bk
from lbistmodel import runs, tables
from lbistmodel.scenario import Scenario

# Field masks written from the register table
FIELD_MASKS = {0x08: 0xFFFFFFFF, 0x0C: 0x00FFFFFF, 0x10: 0x0F1F1FFF, 0x14: 0x0000070F,
               0x18: 0xFFFFFFFF}
STATUS = dict(busy=0, done=1, pass_=2, fail=3, aborted=4, refused=5, mode=6, por_run=7,
              start_ignored=16, write_locked=17, collision=18, overrun=19)


def bit(value, name):
    return (value >> STATUS[name]) & 1


def cause(value):
    return (value >> 8) & 0xF


def fresh(config=4):
    sc = Scenario(config, 'access')
    sc.reset()
    return sc


# ----------------------------------------------------------------------------
# Map and fields
# ----------------------------------------------------------------------------
@pytest.mark.parametrize('config', (1, 3, 4))
def test_fields_and_reset_values(config):
    row = tables.row(config)
    sc = fresh(config)
    assert sc.read(0x00) == 0
    assert sc.read(0x04) == 0
    assert sc.read(0x08) == row.seed
    assert sc.read(0x0C) == row.n
    assert sc.read(0x10) == row.l | row.d << 16 | row.i << 24
    assert sc.read(0x14) == row.s | row.p << 8
    assert sc.read(0x18) == row.golden
    assert sc.read(0x1C) == 0
    assert sc.read(0x20) == 0
    assert sc.read(0x24) == 0
    assert sc.read(0x28) == row.ch | row.e << 8 | row.k << 12 | row.lmax << 16
    words = (row.ch + 31) // 32
    assert sc.read(0x2C) == row.lchain | words << 16
    for addr, mask in FIELD_MASKS.items():
        assert sc.write(addr, 0xFFFFFFFF) == 0
        assert sc.read(addr) == mask
    for word in range(words):
        assert sc.write(0x40 + 4 * word, 0xFFFFFFFF) == 0
        width = min(32, row.ch - 32 * word)
        assert sc.read(0x40 + 4 * word) == (1 << width) - 1
    for addr in [0x30, 0x3C, 0x40 + 4 * words, 0x7C, 0xFC, 0x01, 0x0A][:7 if words < 4 else 6]:
        sc.read(addr, err=1, want=0)
        assert sc.write(addr, 1) == 1
    for addr in (0x04, 0x1C, 0x20, 0x24, 0x28, 0x2C):
        before = sc.read(addr)
        assert sc.write(addr, 0xFFFFFFFF) == 1
        assert sc.read(addr) == before


def test_partial_strobe_changes_nothing():
    sc = fresh()
    sc.write(0x08, 0x12345678)
    for strb in range(15):
        assert sc.write(0x08, 0xFFFFFFFF, strb=strb) == 1
        assert sc.write(0x00, 1, strb=strb) == 1
    assert sc.read(0x08) == 0x12345678
    assert bit(sc.read(0x04), 'busy') == 0


def test_access_while_pready_low_is_refused_by_the_model():
    sc = Scenario(4)
    sc.set_rst(0)
    sc.idle(2)
    sc.set_rst(1)
    sc.tick()
    with pytest.raises(bk.ModelError):
        sc.tick(apb=(0, 0x04, 0, 0))


# ----------------------------------------------------------------------------
# Reset and por_start timing
# ----------------------------------------------------------------------------
def test_reset_release_timing():
    sc = Scenario(4)
    sc.set_rst(0)
    sc.idle(3)
    sc.set_rst(1)
    r = sc.now
    outs = [sc.tick() for _ in range(3)]
    assert [o.pready for o in outs] == [0, 0, 1]
    assert sc.now - 1 == r + 2


def test_por_through_release_starts_at_r_plus_4():
    sc = Scenario(4)
    sc.set_por(1)
    r = sc.reset()
    sc.wait_done()
    assert sc.last_run().a == r + 4


def test_por_rise_seen_two_edges_after_first_sample():
    sc = fresh()
    sc.idle(5)
    sc.set_por(1)
    q = sc.now
    sc.idle(5)
    assert sc.last_run() is None or sc.block.run.a == q + 2
    assert sc.block.start_edge == q + 2


def test_rst_low_clears_outputs_in_its_own_cycle():
    sc = fresh()
    sc.write_settings(n=3)
    sc.start()
    sc.idle(40)
    assert sc.last_pins[0] == 1
    sc.set_rst(0)
    out = sc.tick()
    assert out.pins() == (0,) * 10


# ----------------------------------------------------------------------------
# Start, refusal and flags
# ----------------------------------------------------------------------------
@pytest.mark.parametrize('settings,want', [
    (dict(n=0), 1), (dict(l=23), 2), (dict(l=65), 3), (dict(d=0), 4), (dict(d=17), 4),
    (dict(s=0), 5), (dict(p=0), 6), (dict(p=5), 6), (dict(seed=0), 7),
    (dict(n=0, seed=0), 1), (dict(l=1, p=0), 2), (dict(p=7, seed=0), 6)])
def test_refusal_causes_and_timing(settings, want):
    sc = fresh(4)
    sc.write_settings(**settings)
    a = sc.start()
    first = sc.read(0x04)
    assert sc.last_access == a + 2
    assert bit(first, 'busy') == 1 and bit(first, 'done') == 0
    assert sc.last_pins[3] == 0
    assert sc.tick().done == 1
    status = sc.read(0x04)
    assert bit(status, 'busy') == 0 and bit(status, 'refused') == 1 and cause(status) == want
    assert bit(status, 'pass_') == 0 and bit(status, 'fail') == 0
    assert sc.last_run() is None


def test_seed_zero_runs_in_compression_mode():
    sc = fresh(4)
    sc.write_settings(seed=0)
    a = sc.start(mode=bk.MODE_COMPRESS)
    sc.idle(10)
    assert sc.block.run is not None and sc.block.run.a == a
    assert sc.read(0x20) == 0


def test_busy_write_flags_and_clear_precedence():
    sc = fresh(4)
    sc.write_settings(n=3)
    sc.start()
    assert sc.write(0x08, 5) == 1
    assert sc.write(0x00, 1) == 1
    status = sc.read(0x04)
    assert bit(status, 'write_locked') == 1 and bit(status, 'start_ignored') == 1
    assert sc.read(0x08) == tables.row(4).seed
    assert sc.write(0x00, 0x8) == 0
    assert bit(sc.read(0x04), 'write_locked') == 0
    # a flag set at the edge of a CLEAR stays set
    assert sc.write(0x00, 0x9) == 1
    status = sc.read(0x04)
    assert bit(status, 'start_ignored') == 1 and bit(status, 'busy') == 1


def test_collision_at_accepted_rise():
    sc = fresh(4)
    # the synchronizer samples from edge r + 2 on
    sc.tick()
    sc.set_por(1)
    sc.tick()
    assert sc.write(0x08, 0x1234) == 1
    status = sc.read(0x04)
    assert bit(status, 'collision') == 1 and bit(status, 'por_run') == 1
    assert sc.read(0x08) == tables.row(4).seed


def test_abort_idle_and_at_done_edge():
    sc = fresh(4)
    assert sc.write(0x00, 0x4) == 0
    assert sc.read(0x04) == 0
    sc.write_settings(n=1)
    a = sc.start()
    st = sc.settings()
    done = a + bk.run_length(st.n, st.l, st.d, st.s, st.p)
    sc.run_to(done - 2)
    sc.write(0x00, 0x4)
    assert sc.last_access == done
    sc.idle(2)
    status = sc.read(0x04)
    assert bit(status, 'aborted') == 0 and bit(status, 'done') == 1


def test_abort_exit_edges():
    """x = max(b + 1, lp + S); test_mode falls at x + S, done at x + S + 1."""
    sc = fresh(4)
    sc.write_settings(n=3, d=3, s=2, p=2)
    a = sc.start()
    st = sc.settings()
    first = a + 1 + 2 * st.s
    # b between the third and fourth shift of load 1
    b = first + 2 * st.d + 1
    sc.run_to(b - 2)
    sc.write(0x00, 0x4)
    assert sc.last_access == b
    sc.wait_done()
    run = sc.last_run()
    lp = first + 2 * st.d + 1
    x = max(b + 1, lp + st.s)
    assert run.x == x and run.done == x + st.s + 1
    assert len(run.shift_edges) == 3


def test_por_run_loads_reset_settings():
    row = tables.row(4)
    sc = fresh(4)
    sc.write_settings(seed=7, n=2, golden=1, mask=3)
    sc.set_por(1)
    sc.wait_done()
    assert sc.read(0x08) == row.seed
    assert sc.read(0x0C) == row.n
    assert sc.last_run().signature[0] == runs.golden(4)


def test_abort_without_pulses_exits_s_edges_later():
    """With no pulse in the run, lp is b + 1, so x = b + 1 + S."""
    sc = fresh(4)
    sc.write_settings(n=2, s=3)
    a = sc.start()
    b = a + 4
    sc.run_to(b - 2)
    sc.write(0x00, 0x4)
    assert sc.last_access == b
    sc.wait_done()
    run = sc.last_run()
    assert run.x == b + 1 + 3 and run.done == b + 1 + 2 * 3 + 1
    assert run.shift_edges == []
