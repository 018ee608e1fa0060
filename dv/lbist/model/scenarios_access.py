# ============================================================================
# scenarios_access.py : registers, settings check, busy writes and por_start
# ============================================================================
from lbistmodel import block as bk
from lbistmodel import runs
from lbistmodel.scenario import ScenarioError
from lbistmodel.steps import good_signature, identity_reads, passing_run, poll_run, run_reads

PATTERNS = (0xFFFFFFFF, 0x00000000, 0xA5A5A5A5, 0x5A5A5A5A, 0x0F0F0F0F)


def _mask_addrs(sc):
    return [bk.R_MASK0 + 4 * word for word in range(bk.mask_words(sc.row.ch))]


def _unmapped(sc):
    words = bk.mask_words(sc.row.ch)
    addrs = [0x30, 0x34, 0x38, 0x3C, 0x7C, 0x80, 0xC0, 0xFC, 0x05, 0x0A, 0x13, 0x22]
    if words < 4:
        addrs.append(bk.R_MASK0 + 4 * words)
    return addrs


# ----------------------------------------------------------------------------
# Register map
# ----------------------------------------------------------------------------
def _regs(sc):
    sc.reset()
    identity_reads(sc)
    settings = list(bk.SETTINGS_ADDRS) + _mask_addrs(sc)

    # fields of every setting
    for data in PATTERNS:
        for addr in settings:
            sc.write(addr, data, err=0)
        for addr in settings:
            sc.read(addr)

    # addresses outside the map
    for addr in _unmapped(sc):
        sc.read(addr, err=1, want=0)
        sc.write(addr, 0x12345678, err=1)

    # read-only registers keep their values
    for addr in bk.READ_ONLY_ADDRS:
        sc.write(addr, 0xFFFFFFFF, err=1)
        sc.read(addr)

    # partial strobes change nothing
    sc.write(bk.R_SEED, 0x11223344, err=0)
    for strb in (0x0, 0x1, 0x3, 0x7, 0x8, 0xE):
        sc.write(bk.R_SEED, 0xCAFEF00D, strb=strb, err=1)
        sc.write(settings[-1], 0xFFFFFFFF, strb=strb, err=1)
    sc.read(bk.R_SEED, want=0x11223344)
    sc.read(settings[-1])
    sc.write(bk.R_CTRL, bk.CTRL_START, strb=0x1, err=1)
    sc.status(busy=0, done=0)

    # CTRL without a run
    sc.write(bk.R_CTRL, 0, err=0)
    sc.write(bk.R_CTRL, bk.CTRL_ABORT, err=0)
    sc.write(bk.R_CTRL, bk.CTRL_CLEAR, err=0)
    sc.write(bk.R_CTRL, bk.CTRL_MODE, err=0)
    sc.read(bk.R_CTRL, want=0)
    sc.status(busy=0, done=0, aborted=0)

    # reset brings back the row's values
    sc.reset()
    identity_reads(sc)
    sc.finish()


def regs_small(sc):
    _regs(sc)


def regs_minimal(sc):
    _regs(sc)


def regs_large(sc):
    _regs(sc)


# ----------------------------------------------------------------------------
# Settings check
# ----------------------------------------------------------------------------
def _good_settings(sc):
    row = sc.row
    return dict(seed=row.seed, n=row.n, l=row.l, d=row.d, i=row.i, s=row.s, p=row.p)


def _refusal(sc, cause, mode=bk.MODE_SELFTEST, **bad):
    settings = _good_settings(sc)
    settings.update(bad)
    sc.write_settings(**settings)
    before = [sc.read(addr) for addr in (bk.R_MISR, bk.R_PRPG, bk.R_PATTERN)]
    a = sc.start(mode=mode)
    sc.status(busy=1, done=0, refused=0, cause=0)
    if sc.last_access != a + 2:
        raise ScenarioError('first STATUS read not at a + 2')
    sc.status(busy=0, done=1, refused=1, cause=cause, pass_=0, fail=0, aborted=0, mode=mode)
    after = [sc.read(addr) for addr in (bk.R_MISR, bk.R_PRPG, bk.R_PATTERN)]
    if after != before:
        raise ScenarioError('a refused run changed MISR, PRPG or PATTERN in the model')
    run = sc.last_run()
    if run is not None and run.a == a:
        raise ScenarioError('the model ran a refused start')


def refuse_causes(sc):
    """Every refusal cause, causes combined (the lowest is reported), and
    SEED = 0 accepted in compression mode."""
    row = sc.row
    sc.reset()
    passing_run(sc, n=2)
    for cause, bad in ((bk.CAUSE_N_ZERO, dict(n=0)),
                       (bk.CAUSE_L_SHORT, dict(l=row.lchain - 1)),
                       (bk.CAUSE_L_LONG, dict(l=row.lmax + 1)),
                       (bk.CAUSE_L_LONG, dict(l=(1 << bk.L_W) - 1)),
                       (bk.CAUSE_D_RANGE, dict(d=0)),
                       (bk.CAUSE_D_RANGE, dict(d=bk.D_MAX + 1)),
                       (bk.CAUSE_D_RANGE, dict(d=31)),
                       (bk.CAUSE_S_ZERO, dict(s=0)),
                       (bk.CAUSE_P_RANGE, dict(p=0)),
                       (bk.CAUSE_P_RANGE, dict(p=bk.P_MAX + 1)),
                       (bk.CAUSE_SEED_ZERO, dict(seed=0)),
                       (bk.CAUSE_N_ZERO, dict(n=0, l=1, d=0, s=0, p=0, seed=0)),
                       (bk.CAUSE_L_LONG, dict(l=row.lmax + 1, d=0, seed=0)),
                       (bk.CAUSE_D_RANGE, dict(d=0, p=7, seed=0)),
                       (bk.CAUSE_S_ZERO, dict(s=0, seed=0)),
                       (bk.CAUSE_P_RANGE, dict(p=7, seed=0))):
        _refusal(sc, cause, **bad)

    # SEED = 0 is refused in self-test mode only
    sc.write_settings(**dict(_good_settings(sc), seed=0))
    a = sc.start(mode=bk.MODE_COMPRESS)
    sc.status(busy=1)
    sc.status(busy=1, done=0, refused=0, mode=1)
    sc.write(bk.R_CTRL, bk.CTRL_ABORT, err=0)
    sc.wait_done()
    sc.status(busy=0, done=1, refused=0, aborted=1, mode=1, pass_=0, fail=0)
    run_reads(sc)
    if sc.last_run().a != a:
        raise ScenarioError('the compression run did not start in the model')

    # a good run after the refusals
    passing_run(sc, **dict(_good_settings(sc), n=2))
    sc.finish()


def refuse_short_load(sc):
    """L below LCHAIN is refused, so a chain never keeps power-up content;
    L = LCHAIN runs."""
    row = sc.row
    if row.lchain < 2:
        raise ScenarioError('refuse_short_load needs LCHAIN of 2 or more')
    sc.reset()
    for l in (row.lchain - 1, 1, row.lchain // 2):
        _refusal(sc, bk.CAUSE_L_SHORT, l=l)
    passing_run(sc, n=3, l=row.lchain)
    _refusal(sc, bk.CAUSE_L_SHORT, l=row.lchain - 1, n=3)
    sc.finish()


# ----------------------------------------------------------------------------
# Settings writes around START
# ----------------------------------------------------------------------------
def write_before_start(sc):
    """A settings write whose access edge is a - 2, the closest an APB
    master can place it before the START write, is used by the run."""
    sc.reset()
    sc.write_settings(n=6)
    for setting, value in (('n', 2), ('golden', None), ('p', 3), ('l', sc.row.lchain + 3)):
        if setting == 'golden':
            golden = good_signature(sc)
            sc.write_settings(golden=0)
            sc.write_settings(golden=golden)
        else:
            golden = good_signature(sc, **{setting: value})
            sc.write_settings(golden=golden)
            sc.write_settings(**{setting: value})
        written = sc.last_access
        st = sc.settings()
        a = sc.start()
        if written != a - 2:
            raise ScenarioError('settings write at %d, START at %d' % (written, a))
        done = sc.wait_done()
        if done != a + bk.run_length(st.n, st.l, st.d, st.s, st.p):
            raise ScenarioError('run length does not follow the written setting')
        sc.status(done=1, pass_=1, fail=0)
        run_reads(sc)
    sc.finish()


def busy_writes(sc):
    """START, por_start and settings writes while a run is busy: pslverr,
    the sticky flags, CLEAR, and a run that passes with its own settings."""
    sc.reset()
    golden = good_signature(sc, n=4)
    sc.write_settings(n=4, golden=golden)
    values = [sc.read(addr) for addr in bk.SETTINGS_ADDRS]
    masks = [sc.read(addr) for addr in _mask_addrs(sc)]
    sc.start()

    sc.write(bk.R_CTRL, bk.CTRL_START, err=1)
    sc.status(busy=1, start_ignored=1, write_locked=0)
    for addr in list(bk.SETTINGS_ADDRS) + _mask_addrs(sc):
        sc.write(addr, 0x00000003, err=1)
    sc.status(busy=1, start_ignored=1, write_locked=1)
    if [sc.read(addr) for addr in bk.SETTINGS_ADDRS] != values:
        raise ScenarioError('a locked write changed a setting in the model')
    if [sc.read(addr) for addr in _mask_addrs(sc)] != masks:
        raise ScenarioError('a locked write changed CHAIN_MASK in the model')

    sc.write(bk.R_CTRL, bk.CTRL_CLEAR, err=0)
    sc.status(busy=1, start_ignored=0, write_locked=0)
    sc.write(bk.R_CTRL, bk.CTRL_START | bk.CTRL_CLEAR, err=1)
    sc.status(busy=1, start_ignored=1)
    sc.write(bk.R_CTRL, bk.CTRL_CLEAR | bk.CTRL_MODE, err=0)
    sc.status(busy=1, start_ignored=0)

    # a por_start rise while busy is ignored and only flagged
    sc.set_por(1)
    sc.idle(4)
    sc.status(busy=1, start_ignored=1, collision=0, por_run=0)
    sc.set_por(0)
    sc.write(bk.R_GOLDEN, 0x0, err=1)
    sc.wait_done()
    sc.status(busy=0, done=1, pass_=1, start_ignored=1, write_locked=1, por_run=0)
    sc.write(bk.R_CTRL, bk.CTRL_CLEAR, err=0)
    sc.status(start_ignored=0, write_locked=0, collision=0, overrun=0)

    # START with ABORT: ignored ABORT when idle, acting ABORT when busy
    golden = good_signature(sc, n=3)
    sc.write_settings(n=3, golden=golden)
    sc.start(extra=bk.CTRL_ABORT)
    sc.idle(30)
    sc.write(bk.R_CTRL, bk.CTRL_START | bk.CTRL_ABORT, err=1)
    sc.wait_done()
    sc.status(done=1, aborted=1, pass_=0, fail=0, start_ignored=1)
    run_reads(sc)
    sc.start(extra=bk.CTRL_ABORT)
    sc.wait_done()
    sc.status(done=1, aborted=0, pass_=1, start_ignored=1)
    sc.finish()


# ----------------------------------------------------------------------------
# Power-on start
# ----------------------------------------------------------------------------
def por_release(sc):
    """por_start high through reset release starts a run at r + 4, every
    release with it high runs again, and a release with it low does not."""
    sc.set_por(1)
    for _ in range(2):
        r = sc.reset()
        sc.status(busy=0, done=0)
        done = poll_run(sc)
        run = sc.last_run()
        if run.a != r + 4:
            raise ScenarioError('power-on run at %d, release at %d' % (run.a, r))
        row = sc.row
        if done != run.a + bk.run_length(row.n, row.l, row.d, row.s, row.p):
            raise ScenarioError('power-on run length differs from the formula')
        sc.status(busy=0, done=1, por_run=1, mode=0, start_ignored=0)
        run_reads(sc)
    sc.set_por(0)
    sc.reset()
    sc.idle(12)
    sc.status(busy=0, done=0, por_run=0)
    run_reads(sc)
    sc.finish()


def por_after_writes(sc):
    """Settings changed by software, then a por_start rise: the settings
    load the row's values at a, reads show them, and the run is the reset
    run."""
    row = sc.row
    sc.reset()
    sc.write_settings(seed=0x0BADCAFE, n=3, l=row.lchain + 2, d=2, i=3, s=1, p=4,
                      golden=0x13572468, mask=0x5)
    sc.set_por(1)
    q = sc.now
    sc.idle(2)
    sc.read(bk.R_SEED, want=row.seed)
    if sc.last_access != q + 3:
        raise ScenarioError('first read after the rise not at a + 1')
    for addr in list(bk.SETTINGS_ADDRS) + _mask_addrs(sc):
        sc.read(addr)
    sc.status(busy=1, por_run=1, mode=0)
    done = sc.wait_done()
    run = sc.last_run()
    if run.a != q + 2:
        raise ScenarioError('por_start rise seen at %d, first sampled at %d' % (run.a, q))
    signature, _, _ = runs.reset_run(sc.config)
    if run.signature != (signature, 0) or done != run.a + bk.run_length(
            row.n, row.l, row.d, row.s, row.p):
        raise ScenarioError('the por_start run is not the reset run in the model')
    sc.status(busy=0, done=1, por_run=1)
    sc.read(bk.R_MISR, want=signature)
    run_reads(sc)
    sc.set_por(0)
    sc.idle(4)
    sc.finish()


def por_collision(sc):
    """A por_start rise accepted at the access edge of an APB START, of a
    settings write and of a CLEAR: each write gets pslverr and sets
    COLLISION, and the power-on run goes on with the row's settings."""
    row = sc.row
    sc.reset()
    sc.write_settings(n=2)
    for data, addr in ((bk.CTRL_START, bk.R_CTRL), (0x0BADCAFE, bk.R_SEED),
                       (bk.CTRL_CLEAR, bk.R_CTRL)):
        sc.set_por(1)
        q = sc.now
        sc.tick()
        sc.write(addr, data, err=1)
        if sc.last_access != q + 2:
            raise ScenarioError('write not at the accepted rise')
        run = sc.current_run()
        sc.status(busy=1, por_run=1, mode=0, collision=1)
        sc.read(bk.R_SEED, want=row.seed)
        sc.read(bk.R_PATTERNS, want=row.n)
        sc.wait_done()
        if sc.last_run().a != q + 2:
            raise ScenarioError('the power-on run did not start at the write')
        sc.status(busy=0, done=1, por_run=1, collision=1)
        run_reads(sc)
        sc.set_por(0)
        sc.idle(3)
        sc.write(bk.R_CTRL, bk.CTRL_CLEAR, err=0)
        sc.status(collision=0)
        sc.write_settings(n=2)
        del run

    # a rise while busy is no collision: the write is only locked
    golden = good_signature(sc, n=2)
    sc.write_settings(golden=golden)
    sc.start()
    sc.idle(6)
    sc.set_por(1)
    sc.tick()
    sc.write(bk.R_SEED, 0x1, err=1)
    sc.status(busy=1, collision=0, write_locked=1, start_ignored=1, por_run=0)
    sc.wait_done()
    sc.status(done=1, pass_=1, por_run=0)
    sc.set_por(0)
    sc.finish()
