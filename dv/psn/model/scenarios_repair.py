# ============================================================================
# scenarios_repair.py : top-level scenarios of the memory repair flow
# ============================================================================
from psnmodel import packets as pk
from psnmodel.exhaustive import fail_cells, search
from psnmodel.fuse import (
    FC_PROGRAM, FC_RELOAD, FS_FULL, FS_INTERRUPTED, FS_PARITY, FS_VERIFY,
    FUSE_CMD, FUSE_END, FUSE_NODE, FUSE_PULSE, FUSE_SLOT, FUSE_STATUS,
    slot_value)
from psnmodel.repair import (
    CMD_CLEAR, CMD_TRANSFER, RH_CMD, RH_CTRL, RH_LOAD_HI, RH_LOAD_LO, RH_REP_HI, RH_REP_LO, RH_SOL_HI,
    RH_SOL_LO, RH_STATUS, ST_UNREPAIRABLE, covers, pack_word, unpack_word)
from psnmodel.scenario import ScenarioError

MASK32 = 0xFFFFFFFF
BCAST = pk.BCAST

# extra cycles granted to a PROGRAM beyond its pulses, for the blank check
# reads and the read-back
PROGRAM_SLACK = 300


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
def hosts(s):
    return s.row.repair_nodes()


def host_model(s, nd):
    return s.net.hosts[nd.node_id]


def random_map(s, nd, want_repairable, used_rows=(), used_ios=(),
               max_events=10):
    """Fail events of one memory; repairable or not as asked, by the search."""
    rng = s.rng
    nrows = nd.words // nd.cmux
    for _ in range(500):
        hot_rows = rng.sample(range(nrows), min(nrows, rng.randint(1, nd.rows + 3)))
        hot_ios = rng.sample(range(nd.width), min(nd.width, rng.randint(1, nd.cols + 3)))
        events = []
        for _ in range(rng.randint(1, max_events)):
            row = rng.choice(hot_rows)
            addr = (row << nd.cmux_log2) | rng.randrange(nd.cmux)
            bits = 0
            for _ in range(rng.randint(1, 3)):
                bits |= 1 << rng.choice(hot_ios)
            events.append((addr, bits))
        cells = fail_cells(nd.cmux, nd.width, events)
        if search(nd.rows, nd.cols, cells, used_rows, used_ios)[0] == want_repairable:
            return events
    raise ScenarioError('no %s map found for node %d'
                        % ('repairable' if want_repairable else 'unrepairable',
                           nd.node_id))


def drive(s, per_host, gap_prob=0.0):
    """Drive each host's events in order, one per cycle per host at most."""
    queues = dict((h, list(events)) for h, events in per_host.items() if events)
    while queues:
        for h in sorted(queues):
            if gap_prob and s.rng.random() < gap_prob:
                continue
            addr, bits = queues[h].pop(0)
            s.fail(h, addr, bits)
            if not queues[h]:
                del queues[h]
        s.idle(1)


def idle_until(s, cycle):
    if s.now > cycle:
        raise ScenarioError('cycle %d already driven' % cycle)
    s.idle(cycle - s.now)


def fail_at(s, cycle, host, addr, bits):
    idle_until(s, cycle)
    s.fail(host, addr, bits)
    s.idle(1)


def target_cycle(s, nd):
    """Cycle in which the last word sent so far is at node nd."""
    accepted = s.now - 1
    return accepted + 1 + nd.node_id


def settle(s):
    """Let every word and event in flight pass the chain and the analyzers."""
    s.idle(s.row.n + 8)


def expect_status(s, nd, events, preload=0):
    """Model self-check against the search before the RTL is compared."""
    model = host_model(s, nd)
    cycle = s.now + 4
    status = model.reg_read(cycle, RH_STATUS)
    rows, ios = unpack_word(nd, preload)
    used_rows = set(r for r in rows if r is not None)
    used_ios = set(c for c in ios if c is not None)
    cells = fail_cells(nd.cmux, nd.width, events)
    ok, srows, sios = search(nd.rows, nd.cols, cells, used_rows, used_ios)
    if bool(status >> ST_UNREPAIRABLE & 1) == ok:
        raise ScenarioError('model and search disagree on node %d' % nd.node_id)
    if ok:
        solution = (model.reg_read(cycle, RH_SOL_LO)
                    | model.reg_read(cycle, RH_SOL_HI) << 32)
        if not covers(nd, solution, cells):
            raise ScenarioError('model solution of node %d leaves a fail' % nd.node_id)
        used = (status >> 8 & 3) + (status >> 10 & 3)
        if used != len(srows) + len(sios):
            raise ScenarioError('model solution of node %d is not the smallest'
                                % nd.node_id)
    return ok


def read_host(s, nd):
    s.reg_read(nd.node_id, RH_STATUS, 3)


def read_repair(s, nd):
    s.reg_read(nd.node_id, RH_REP_LO, 4)


def start_analysis(s):
    s.reg_write(BCAST, RH_CTRL, [1])
    s.reg_write(BCAST, RH_CMD, [CMD_CLEAR])
    settle(s)


def program_wait(s, node_id, word):
    """Cycles that a PROGRAM of this record may take, generously."""
    index, order = s.fuse.program_order(node_id, word)
    slots = (index if index is not None else s.row.slots) - s.fuse.end + 1
    per_slot = (s.row.slot_bits // 32 + 2) * (s.row.rdlat + 2)
    return len(order) * (s.fuse.pulse + 8) + slots * per_slot + PROGRAM_SLACK


def program(s, node_id, word, check=True):
    wait = program_wait(s, node_id, word)
    s.reg_write(0, FUSE_NODE, [node_id, word & MASK32, word >> 32])
    s.reg_write(0, FUSE_CMD, [FC_PROGRAM])
    s.idle(wait)
    status = s.fuse.reg_read(FUSE_STATUS)
    if check:
        s.reg_read(0, FUSE_STATUS, 1)
        s.reg_read(0, FUSE_SLOT, 1)
        s.reg_read(0, FUSE_END, 1)
    s.reg_write(0, FUSE_STATUS, [0x3FC])
    return status


def set_pulse(s, cycles):
    s.reg_write(0, FUSE_PULSE, [cycles])


def image_with(row, records):
    """Fuse words holding (node, word) records from slot 0."""
    value = 0
    for k, (node_id, word) in enumerate(records):
        value |= slot_value(row, node_id, word) << (k * row.slot_bits)
    return [(value >> (32 * k)) & MASK32 for k in range(row.fuse_words)]


def random_repair(s, nd):
    rows = [s.rng.randrange(nd.words // nd.cmux) for _ in range(nd.rows)]
    ios = [s.rng.randrange(nd.width) for _ in range(nd.cols)]
    return pack_word(nd, rows, ios)


# ----------------------------------------------------------------------------
# The whole flow
# ----------------------------------------------------------------------------
def _flow(s):
    s.fuse_pulse(24)
    s.boot()
    set_pulse(s, 24)
    start_analysis(s)
    for nd in hosts(s):
        read_host(s, nd)

    # first insertion, fails on the pins
    maps = dict((nd.host_num, random_map(s, nd, True)) for nd in hosts(s))
    drive(s, maps, gap_prob=0.3)
    settle(s)
    for nd in hosts(s):
        expect_status(s, nd, maps[nd.host_num])
        read_host(s, nd)

    # soft repair and a clean rerun: a repaired memory gives no event
    s.reg_write(BCAST, RH_CMD, [CMD_TRANSFER])
    settle(s)
    s.reg_write(BCAST, RH_CMD, [CMD_CLEAR])
    settle(s)
    for nd in hosts(s):
        read_host(s, nd)
        read_repair(s, nd)

    # fuses, then a reset and the load
    words = {}
    for nd in hosts(s):
        word = host_model(s, nd).repair_word(s.now)
        words[nd.node_id] = word
        if word:
            program(s, nd.node_id, word)
    s.boot()
    for nd in hosts(s):
        read_repair(s, nd)
        read_host(s, nd)
    s.reg_read(0, FUSE_STATUS, 1)
    s.reg_read(0, FUSE_END, 1)

    # clean rerun of the fused part
    start_analysis(s)
    for nd in hosts(s):
        read_host(s, nd)
    for nd in hosts(s):
        if host_model(s, nd).repair_word(s.now) != words[nd.node_id]:
            raise ScenarioError('node %d lost its repair over the load' % nd.node_id)


def rep_flow_small8(s):
    _flow(s)


def rep_flow_small16(s):
    _flow(s)


def rep_flow_small32(s):
    _flow(s)


def rep_flow_system(s):
    _flow(s)


# ----------------------------------------------------------------------------
# Random maps against the search
# ----------------------------------------------------------------------------
def rep_random_maps(s):
    s.boot()
    s.reg_write(BCAST, RH_CTRL, [1])
    for _ in range(24):
        s.reg_write(BCAST, RH_CMD, [CMD_CLEAR])
        settle(s)
        maps = {}
        for nd in hosts(s):
            maps[nd.host_num] = random_map(s, nd, s.rng.random() < 0.5)
        drive(s, maps, gap_prob=0.2)
        settle(s)
        for nd in hosts(s):
            expect_status(s, nd, maps[nd.host_num])
            read_host(s, nd)


def rep_second_insertion(s):
    """CLEAR loads the spares in use, and a second map adds to them."""
    s.fuse_pulse(24)
    s.boot()
    set_pulse(s, 24)
    start_analysis(s)
    first = {}
    for nd in hosts(s):
        # leave room for the second insertion where the memory has it
        first[nd.host_num] = random_map(s, nd, True, max_events=2)
    drive(s, first)
    settle(s)
    s.reg_write(BCAST, RH_CMD, [CMD_TRANSFER])
    settle(s)
    for nd in hosts(s):
        word = host_model(s, nd).repair_word(s.now)
        if word:
            program(s, nd.node_id, word)

    s.reg_write(BCAST, RH_CMD, [CMD_CLEAR])
    settle(s)
    second = {}
    preload = {}
    for nd in hosts(s):
        preload[nd.host_num] = host_model(s, nd).repair_word(s.now)
        rows, ios = unpack_word(nd, preload[nd.host_num])
        used_rows = set(r for r in rows if r is not None)
        used_ios = set(c for c in ios if c is not None)
        want = s.rng.random() < 0.7
        try:
            second[nd.host_num] = random_map(s, nd, want, used_rows, used_ios, 4)
        except ScenarioError:
            second[nd.host_num] = random_map(s, nd, not want, used_rows, used_ios, 4)
    drive(s, second, gap_prob=0.2)
    settle(s)
    for nd in hosts(s):
        expect_status(s, nd, second[nd.host_num], preload[nd.host_num])
        read_host(s, nd)
    s.reg_write(BCAST, RH_CMD, [CMD_TRANSFER])
    settle(s)
    for nd in hosts(s):
        read_host(s, nd)
        read_repair(s, nd)

    # the newer record overrides the first one at the next load
    for nd in hosts(s):
        word = host_model(s, nd).repair_word(s.now)
        if word != preload[nd.host_num]:
            program(s, nd.node_id, word)
    s.boot()
    for nd in hosts(s):
        read_repair(s, nd)
    s.reg_read(0, FUSE_STATUS, 1)


# ----------------------------------------------------------------------------
# Full rate and commands that meet events
# ----------------------------------------------------------------------------
def rep_full_rate(s):
    """Back-to-back fails on one row, then a fail on every cycle."""
    s.boot()
    start_analysis(s)
    maps = {}
    for nd in hosts(s):
        row = s.rng.randrange(nd.words // nd.cmux)
        events = []
        for k in range(6):
            addr = (row << nd.cmux_log2) | (k % nd.cmux)
            events.append((addr, 1 << s.rng.randrange(nd.width)))
        maps[nd.host_num] = events
    drive(s, maps)
    settle(s)
    for nd in hosts(s):
        expect_status(s, nd, maps[nd.host_num])
        read_host(s, nd)

    s.reg_write(BCAST, RH_CMD, [CMD_CLEAR])
    settle(s)
    maps = {}
    for nd in hosts(s):
        events = []
        for _ in range(40):
            addr = s.rng.randrange(nd.words)
            bits = 1 << s.rng.randrange(nd.width) if s.rng.random() < 0.8 else 0
            events.append((addr, bits))
        maps[nd.host_num] = events
    drive(s, maps)
    settle(s)
    for nd in hosts(s):
        expect_status(s, nd, maps[nd.host_num])
        read_host(s, nd)

    # repeated fails and bits above WIDTH only add to the count
    again = {}
    for nd in hosts(s):
        again[nd.host_num] = (maps[nd.host_num][:10]
                              + [(0, 1 << nd.width), (0, 1 << 71)])
    drive(s, again)
    settle(s)
    for nd in hosts(s):
        read_host(s, nd)


def rep_cmd_meets_event(s):
    """CLEAR, TRANSFER and ENABLE with events around the edge they act at."""
    s.boot()
    nds = hosts(s)
    nd = [n for n in nds if n.rows == 2 and n.cols == 2][0]
    h = nd.host_num

    def row_of(row):
        return row << nd.cmux_log2

    # ENABLE: acts on events from the cycle after its edge
    s.reg_write(nd.node_id, RH_CTRL, [1])
    e = target_cycle(s, nd)
    fail_at(s, e, h, row_of(1), 1 << 0)
    fail_at(s, e + 1, h, row_of(2), 1 << 1)
    settle(s)
    read_host(s, nd)

    # CLEAR at edge e: the events of e - 2 and e - 1 are discarded, e and
    # e + 1 count
    fail_at(s, s.now, h, row_of(3), 1 << 2)
    s.reg_write(nd.node_id, RH_CMD, [CMD_CLEAR])
    e = target_cycle(s, nd)
    fail_at(s, e - 2, h, row_of(4), 1 << 3)
    fail_at(s, e - 1, h, row_of(5), 1 << 0)
    fail_at(s, e, h, row_of(6), 1 << 1)
    fail_at(s, e + 1, h, row_of(7), 1 << 2)
    settle(s)
    read_host(s, nd)

    # TRANSFER at edge e copies events up to e - 4
    s.reg_write(nd.node_id, RH_CMD, [CMD_CLEAR])
    settle(s)
    s.reg_write(nd.node_id, RH_CMD, [CMD_TRANSFER])
    e = target_cycle(s, nd)
    fail_at(s, e - 4, h, row_of(8), 1 << 0)
    fail_at(s, e - 3, h, row_of(9), 1 << 1)
    fail_at(s, e - 2, h, row_of(10), 1 << 2)
    fail_at(s, e - 1, h, row_of(11), 1 << 3)
    settle(s)
    read_host(s, nd)
    read_repair(s, nd)

    # ENABLE cleared at edge e: the event of e is still taken
    s.reg_write(nd.node_id, RH_CMD, [CMD_CLEAR])
    settle(s)
    s.reg_write(nd.node_id, RH_CTRL, [0])
    e = target_cycle(s, nd)
    fail_at(s, e - 1, h, row_of(1), 1 << 0)
    fail_at(s, e, h, row_of(2), 1 << 1)
    fail_at(s, e + 1, h, row_of(3), 1 << 2)
    settle(s)
    read_host(s, nd)
    if not host_model(s, nd).taken_events():
        raise ScenarioError('no event taken')


# ----------------------------------------------------------------------------
# Unrepairable maps and fuse limits
# ----------------------------------------------------------------------------
def rep_unrepairable(s):
    s.boot()
    start_analysis(s)
    maps = dict((nd.host_num, random_map(s, nd, False)) for nd in hosts(s))
    drive(s, maps, gap_prob=0.1)
    settle(s)
    for nd in hosts(s):
        expect_status(s, nd, maps[nd.host_num])
    s.reg_write(BCAST, RH_CMD, [CMD_TRANSFER])
    settle(s)
    for nd in hosts(s):
        read_host(s, nd)
        read_repair(s, nd)


def rep_fuse_full(s):
    """Every slot used, then a PROGRAM that finds no blank slot."""
    s.fuse_pulse(8)
    s.boot()
    set_pulse(s, 8)
    nd = hosts(s)[0]
    for _ in range(s.row.slots):
        program(s, nd.node_id, random_repair(s, nd))
    before = s.fuse.image_words()
    program(s, nd.node_id, random_repair(s, nd))
    if not s.fuse.reg_read(FUSE_STATUS) >> FS_FULL & 1:
        raise ScenarioError('the model did not find the array full')
    if s.fuse.image_words() != before:
        raise ScenarioError('a full array was changed')
    s.boot()
    read_repair(s, nd)
    s.reg_read(0, FUSE_STATUS, 1)
    s.reg_read(0, FUSE_END, 1)


def _verify_fail(s, stuck_offset):
    s.fuse_pulse(24)
    s.fuse_stuck([stuck_offset])
    s.boot()
    set_pulse(s, 24)
    nd = hosts(s)[1]
    # a record whose bit at the stuck offset must be blown
    for _ in range(200):
        word = random_repair(s, nd)
        value = slot_value(s.row, nd.node_id, word)
        if value >> stuck_offset & 1:
            break
    else:
        raise ScenarioError('no record blows the stuck bit')
    if not program(s, nd.node_id, word) >> FS_VERIFY & 1:
        raise ScenarioError('the model saw no verify failure')
    word2 = random_repair(s, nd)
    program(s, nd.node_id, word2)
    s.boot()
    read_repair(s, nd)
    s.reg_read(0, FUSE_STATUS, 1)
    s.reg_read(0, FUSE_END, 1)
    flag = FS_INTERRUPTED if stuck_offset == 0 else FS_PARITY
    if not s.fuse.reg_read(FUSE_STATUS) >> flag & 1:
        raise ScenarioError('the load skipped no damaged slot')


def rep_verify_fail_data(s):
    _verify_fail(s, 7 + 1)


def rep_verify_fail_valid(s):
    _verify_fail(s, 0)


# ----------------------------------------------------------------------------
# Resets in a load and in a program
# ----------------------------------------------------------------------------
def rep_reset_mid_load(s):
    records = []
    for nd in hosts(s):
        records.append((nd.node_id, random_repair(s, nd)))
    s.fuse_image(image_with(s.row, records))
    s.reset()
    s.idle(12)
    s.reset()
    s.wait_done()
    s.idle(2)
    s.sync()
    for nd in hosts(s):
        read_repair(s, nd)
    s.reg_read(0, FUSE_STATUS, 1)


def rep_reset_mid_program(s):
    """A reset in the second pulse leaves one bit blown and valid 0."""
    s.boot()
    nd = [n for n in hosts(s) if n.rows >= 1][0]
    # two 1 bits before the valid bit: one node bit, one repair word bit
    node_bits = bin(nd.node_id).count('1')
    if node_bits != 1:
        raise ScenarioError('node %d has %d identifier bits' % (nd.node_id, node_bits))
    word = 1
    index, order = s.fuse.program_order(nd.node_id, word)
    if len(order) != 3:
        raise ScenarioError('record blows %d bits' % len(order))
    s.reg_write(0, FUSE_NODE, [nd.node_id, word, 0])
    s.reg_write(0, FUSE_CMD, [FC_PROGRAM])
    start = s.now + 1
    s.idle(2)
    # with a 100-cycle pulse the first pulse ends near start + 101 and the
    # second cannot end before start + 203
    idle_until(s, start + 150)
    s.reset()
    if [b for b in order if s.fuse.bits[b]] != order[:1]:
        raise ScenarioError('the reset did not fall in the second pulse')
    s.wait_done()
    s.idle(2)
    s.sync()
    s.reg_read(0, FUSE_STATUS, 1)
    s.reg_read(0, FUSE_END, 1)
    if not s.fuse.reg_read(FUSE_STATUS) >> FS_INTERRUPTED & 1:
        raise ScenarioError('the load found no interrupted slot')
    program(s, nd.node_id, word)
    s.boot()
    read_repair(s, nd)
    s.reg_read(0, FUSE_STATUS, 1)


# ----------------------------------------------------------------------------
# RELOAD after an appended record
# ----------------------------------------------------------------------------
def rep_reload_appended(s):
    """RELOAD steps every repair register once, to its newest record."""
    records = []
    for nd in hosts(s):
        records.append((nd.node_id, random_repair(s, nd)))
    s.fuse_image(image_with(s.row, records))
    s.fuse_pulse(16)
    s.boot()
    set_pulse(s, 16)
    for nd in hosts(s):
        read_repair(s, nd)
    for nd in hosts(s)[:4]:
        program(s, nd.node_id, random_repair(s, nd))
    s.reg_write(0, FUSE_CMD, [FC_RELOAD])
    s.idle(2)
    s.wait_done()
    s.idle(2)
    s.sync()
    for nd in hosts(s):
        read_repair(s, nd)
    s.reg_read(0, FUSE_STATUS, 1)


# ----------------------------------------------------------------------------
# Load time
# ----------------------------------------------------------------------------
def _load_bound(s):
    """Every slot holds a record, so the load is the longest there is."""
    nds = hosts(s)
    records = []
    for k in range(s.row.slots):
        nd = nds[k % len(nds)]
        records.append((nd.node_id, random_repair(s, nd)))
    s.fuse_image(image_with(s.row, records))
    s.boot()
    for nd in nds:
        read_repair(s, nd)
    s.reg_write(0, FUSE_CMD, [FC_RELOAD])
    s.idle(2)
    s.wait_done()
    s.idle(2)
    s.sync()
    s.reg_read(0, FUSE_END, 1)


def rep_load_bound_small8(s):
    _load_bound(s)


def rep_load_bound_prod(s):
    _load_bound(s)



# ----------------------------------------------------------------------------
# Status timing against events and CLEAR
# ----------------------------------------------------------------------------
def _read_with_events(s, nd, idx, events):
    """REG_READ of one register of nd; 'events' are (offset, addr, bits)
    placed relative to the cycle X in which the first payload word is at the
    node, which is the cycle of the snapshot."""
    for word in pk.split(pk.header(pk.OP_REG_READ, nd.node_id, idx, 1), s.w):
        s.word(word, gap=0)
    x = s.now + 1 + nd.node_id
    schedule = dict((x + offset, (addr, bits)) for offset, addr, bits in events)
    if min(schedule) < s.now:
        raise ScenarioError('event before the payload is sent')
    payload = [s.rng.getrandbits(s.w) for _ in range(s.wpr)]
    while payload or max(schedule) >= s.now:
        if s.now in schedule:
            addr, bits = schedule[s.now]
            s.fail(nd.host_num, addr, bits)
        if payload:
            s.word(payload.pop(0), gap=0)
        else:
            s.idle(1)


def _status_timing(s):
    s.boot()
    nd = [n for n in hosts(s) if n.node_id >= 4 and n.rows + n.cols >= 2][0]

    def addr(row):
        return row << nd.cmux_log2

    s.reg_write(nd.node_id, RH_CTRL, [1])
    s.reg_write(nd.node_id, RH_CMD, [CMD_CLEAR])
    settle(s)

    # an event three cycles before the snapshot is not yet in it
    _read_with_events(s, nd, RH_STATUS, [(-3, addr(1), 1)])
    settle(s)
    read_host(s, nd)
    # four cycles before, it is
    _read_with_events(s, nd, RH_STATUS, [(-4, addr(2), 2)])
    settle(s)
    _read_with_events(s, nd, RH_SOL_LO, [(-3, addr(3), 1)])
    settle(s)
    _read_with_events(s, nd, RH_SOL_LO, [(-4, addr(4), 1)])
    settle(s)

    # the closest read after a CLEAR shows the cleared state
    s.reg_write(nd.node_id, RH_CMD, [CMD_CLEAR])
    s.reg_read(nd.node_id, RH_STATUS, 3)
    settle(s)


def rep_status_timing_small8(s):
    _status_timing(s)


def rep_status_timing_small32(s):
    _status_timing(s)


# ----------------------------------------------------------------------------
# Held LO halves
# ----------------------------------------------------------------------------
def _held_halves(s):
    """HI writes alone, after reset and after a LO write, on every host."""
    s.boot()
    for nd in hosts(s):
        s.reg_write(nd.node_id, RH_REP_HI, [s.rng.getrandbits(32)])
        s.reg_write(nd.node_id, RH_LOAD_HI, [s.rng.getrandbits(32)])
        s.reg_read(nd.node_id, RH_REP_LO, 4)
    for nd in hosts(s):
        s.reg_write(nd.node_id, RH_REP_LO, [s.rng.getrandbits(32)])
        s.reg_write(nd.node_id, RH_LOAD_LO, [s.rng.getrandbits(32)])
        s.reg_read(nd.node_id, RH_REP_LO, 4)
        s.reg_write(nd.node_id, RH_REP_HI, [s.rng.getrandbits(32)])
        s.reg_write(nd.node_id, RH_LOAD_HI, [s.rng.getrandbits(32)])
        s.reg_read(nd.node_id, RH_REP_LO, 4)
    s.boot()
    for nd in hosts(s):
        s.reg_write(nd.node_id, RH_REP_HI, [MASK32])
        s.reg_read(nd.node_id, RH_REP_LO, 2)


def rep_held_halves_small8(s):
    _held_halves(s)


def rep_held_halves_prod(s):
    _held_halves(s)


# ----------------------------------------------------------------------------
# Commands refused while busy
# ----------------------------------------------------------------------------
def rep_refused_busy(s):
    """RELOAD and PROGRAM during a PROGRAM, and both bits at once, with the
    status read once the PROGRAM has ended."""
    s.fuse_pulse(120)
    s.boot()
    set_pulse(s, 120)
    nd = hosts(s)[0]
    word = random_repair(s, nd) | 1
    wait = program_wait(s, nd.node_id, word)
    s.reg_write(0, FUSE_NODE, [nd.node_id, word & MASK32, word >> 32])
    s.reg_write(0, FUSE_CMD, [FC_PROGRAM])
    s.reg_write(0, FUSE_CMD, [FC_RELOAD])
    s.reg_write(0, FUSE_CMD, [FC_PROGRAM])
    s.idle(wait)
    s.reg_read(0, FUSE_STATUS, 1)
    s.reg_read(0, FUSE_END, 2)
    s.reg_write(0, FUSE_STATUS, [0x3FC])
    s.reg_write(0, FUSE_CMD, [FC_RELOAD | FC_PROGRAM])
    s.reg_read(0, FUSE_STATUS, 1)
    s.idle(8)
