# ============================================================================
# scenarios_access.py : register map, strobes, LOCK and writes in every state
# ============================================================================
from stcmodel import block as bk
from stcmodel.scenario import ScenarioError
from stcmodel.steps import boot, field, want_outcomes

T_TEST = 200
READ_ONLY = (bk.R_STATUS, bk.R_RESULTS, bk.R_HUNG, bk.R_COUNTS, bk.R_OUTCOME_LO,
             bk.R_OUTCOME_HI, bk.R_CONFIG)
UNMAPPED = (0x2C, 0x30, 0x3C, 0x80, 0xC0, 0xFC, 0x05, 0x42)


def _want(condition, text):
    if not condition:
        raise ScenarioError(text)


def access_map(sc):
    """Every register read; writes to read-only and unmapped addresses and
    writes with partial strobes get pslverr and change nothing; every
    setting written with all ones and with zeros reads back its fields."""
    boot(sc)
    sc.read_all()
    for addr in READ_ONLY:
        before = sc.read(addr)
        sc.write(addr, 0xFFFFFFFF, err=1)
        sc.read(addr, want=before)
    for addr in UNMAPPED:
        sc.read(addr, want=0, err=1)
        sc.write(addr, 0xFFFFFFFF, err=1)
    sc.status(write_locked=0)
    for strb in (0x0, 0x1, 0x7, 0xE):
        sc.write(bk.R_PERIOD, 0x12345678, strb=strb, err=1)
        sc.write(bk.R_STEP0 + 4 * 9, 0x3FFFFFFF, strb=strb, err=1)
    sc.read(bk.R_PERIOD, want=sc.row.period)
    sc.status(write_locked=0, key_error=0)
    settings = (bk.R_SCHED, bk.R_PERIOD, bk.R_HOLD_WAIT) + \
        tuple(bk.R_STEP0 + 4 * i for i in range(16))
    for value in (0xFFFFFFFF, 0x00000000, 0xA5A5A5A5):
        for addr in settings:
            sc.write(addr, value, err=0)
            sc.read(addr)
    sc.status(write_locked=0)
    sc.finish()


def shift_limit(sc):
    """SHIFT written above 20 reads back as written and acts as 20: a step
    of TIMEOUT 1 is then long enough, and its watchdog counts 2^20 cycles a
    unit (the engine ends long before)."""
    boot(sc)
    sc.write_step(5, 0x1, 1)
    sc.write_sched(first=5, last=5, shift=31)
    sc.read(bk.R_SCHED)
    sched = field(sc)
    _want(not sched.refused and sched.steps[0].t == 1 << 20, 'SHIFT 31 did not act as 20')
    sc.write_sched(shift=21)
    sc.read(bk.R_SCHED)
    sched = field(sc)
    _want(not sched.refused, 'SHIFT 21 refused')
    sc.write_sched(shift=0)
    sched = field(sc)
    _want(sched.refused == bk.CAUSE_SHORT, 'TIMEOUT 1 at SHIFT 0 not refused')
    sc.read_results()
    sc.finish()


def lock_writes(sc):
    """Writes refused during the power-on schedule, during a field schedule
    and after LOCK, each with pslverr and WRITE_LOCKED. LOCK holds until
    reset, CLEAR leaves LOCKED set, and commands still act when locked."""
    for j in range(sc.ne):
        sc.setup_engine(j, run=30 + 3 * j)
    sc.reset(por=1)
    sc.idle(10)
    sc.write(bk.R_SCHED, 0x00000033, err=1)
    sc.ctrl(bk.CTRL_LOCK, err=0)
    sc.status(locked=1, write_locked=1, busy=1)
    sc.wait_end()
    sc.write(bk.R_HOLD_WAIT, 99, err=1)
    sc.clear()
    sc.status(locked=1, write_locked=0)
    sched = field(sc)
    _want(sched.passed, 'START refused when locked')
    sc.reset(por=1)
    sc.status(locked=0)
    sc.wait_end()
    sc.write(bk.R_PERIOD, 1234, err=0)
    sc.start()
    sc.idle(12)
    sc.write(bk.R_PERIOD, 4321, err=1)
    sc.write_step(3, 0x2, T_TEST, err=1)
    sc.ctrl(bk.CTRL_LOCK, err=0)
    sc.wait_end()
    sc.status(locked=1, write_locked=1)
    sc.read(bk.R_PERIOD, want=1234)
    sc.read(bk.R_STEP0 + 12)
    sc.finish()


def reads_during_schedule(sc):
    """STATUS, RESULTS and OUTCOME read in every phase of a field schedule:
    NOT_RUN from the request edge, STEP moving on at each step end."""
    boot(sc)
    sc.write_step(5, 0x3, T_TEST)
    sc.write_step(6, 0xC, T_TEST)
    sc.write_sched(first=5, last=6)
    sc.program(0, run=60)
    sc.program(3, run=60)
    sc.start()
    sched = sc.block.sched
    while sched.z is None:
        sc.read(bk.R_STATUS)
        sc.read(bk.R_RESULTS)
        sc.read(bk.R_OUTCOME_LO)
    sc.read_results()
    want_outcomes(sched, 6, {2: bk.OUT_PASS, 3: bk.OUT_PASS})
    sc.finish()
