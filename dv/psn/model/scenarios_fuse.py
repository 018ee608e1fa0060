# ============================================================================
# scenarios_fuse.py : top-level scenarios of the fuse controller
# ============================================================================
from psnmodel.fuse import (
    FC_PROGRAM, FC_RELOAD, FS_BUSY, FS_DONE, FS_FULL, FS_LOADED, FS_REFUSED,
    FS_VERIFY, FUSE_CMD, FUSE_END, FUSE_NODE, FUSE_PULSE, FUSE_STATUS,
    slot_value)
from psnmodel.repair import RH_REP_LO, pack_word
from psnmodel.scenario import ScenarioError

MASK32 = 0xFFFFFFFF
STICKY = 0x3FC


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
def hosts(s):
    return s.row.repair_nodes()


def random_repair(s, nd):
    rows = [s.rng.randrange(nd.words // nd.cmux) for _ in range(nd.rows)]
    ios = [s.rng.randrange(nd.width) for _ in range(nd.cols)]
    return pack_word(nd, rows, ios)


def image_of(row, slots):
    """Fuse words of a {slot: value} map."""
    value = 0
    for index, slot in slots.items():
        value |= slot << (index * row.slot_bits)
    return [(value >> (32 * k)) & MASK32 for k in range(row.fuse_words)]


def used_slot(s, kind):
    """A slot that is not blank: a record, an interrupted one, one with bad
    parity or one naming a scan host."""
    nd = s.rng.choice(hosts(s))
    value = slot_value(s.row, nd.node_id, random_repair(s, nd))
    if kind == 1:
        return value & ~1
    if kind == 2:
        return value ^ 2
    if kind == 3 and s.row.scan_nodes():
        return slot_value(s.row, s.row.scan_nodes()[0].node_id, random_repair(s, nd))
    return value


def idle_until(s, cycle):
    if s.now > cycle:
        raise ScenarioError('cycle %d already driven, now %d' % (cycle, s.now))
    s.idle(cycle - s.now)


def read_fuse_regs(s):
    s.reg_read(0, FUSE_STATUS, 1)
    s.reg_read(0, FUSE_END, 2)


def write_at(s, cycle, index, values):
    """Root REG_WRITE that takes effect at edge 'cycle'."""
    idle_until(s, cycle - s.wpr * (1 + len(values)))
    s.reg_write(0, index, values)


def read_at(s, cycle, index, length=1):
    """Root REG_READ whose first register is taken in 'cycle'."""
    idle_until(s, cycle - s.wpr - 1)
    s.reg_read(0, index, length)


def record(s, node_id, word):
    s.reg_write(0, FUSE_NODE, [node_id, word & MASK32, word >> 32])


def program_cmd(s, at=None):
    """PROGRAM written at edge 'at', or as soon as it can be sent."""
    edge = s.now + 2 * s.wpr if at is None else at
    write_at(s, edge, FUSE_CMD, [FC_PROGRAM])
    return edge


def timeline(s, edge):
    """Cycles of the PROGRAM written at 'edge', once the model has run it."""
    if s.now <= edge:
        s.idle(edge + 1 - s.now)
    tl = s.fuse.timeline
    if tl is None or tl['edge'] != edge:
        raise ScenarioError('no PROGRAM started at edge %d' % edge)
    return tl


def wrap_up(s, tl):
    """Status, end and slot once the PROGRAM has ended, then a clear."""
    if s.now < tl['busy_last'] + 2:
        idle_until(s, tl['busy_last'] + 2)
    read_fuse_regs(s)
    s.reg_write(0, FUSE_STATUS, [STICKY])


def program(s, node_id, word):
    """PROGRAM of one record, then its status, slot and end read back."""
    record(s, node_id, word)
    tl = timeline(s, program_cmd(s))
    idle_until(s, tl['busy_last'] + 2)
    status = s.fuse.reg_read(FUSE_STATUS)
    wrap_up(s, tl)
    return status


def reload(s):
    s.reg_write(0, FUSE_CMD, [FC_RELOAD])
    s.idle(2)
    s.wait_done()
    s.idle(2)
    s.sync()


def expect_bit(s, value, bit, level, what):
    if (value >> bit & 1) != level:
        raise ScenarioError('%s: model bit %d is %d' % (what, bit, value >> bit & 1))


# ----------------------------------------------------------------------------
# Blank read-back after PROGRAM
# ----------------------------------------------------------------------------
def _blank_readback(s, pulse):
    """A PROGRAM whose pulses blow nothing leaves the end of the list at its
    slot, so the next PROGRAM writes there and a load reaches that record.
    The image holds a record, a blank slot and two used slots behind it, so
    the second PROGRAM also steps over used slots before the dead one."""
    nds = hosts(s)
    first, second, third = nds[0], nds[1 % len(nds)], nds[2 % len(nds)]
    slots = {0: slot_value(s.row, first.node_id, random_repair(s, first)),
             2: slot_value(s.row, second.node_id, random_repair(s, second)),
             3: slot_value(s.row, 3, 1) & ~1}
    s.fuse_image(image_of(s.row, slots))
    s.fuse_pulse(pulse)
    s.fuse_dead([1])
    s.boot()
    s.reg_write(0, FUSE_PULSE, [pulse])
    read_fuse_regs(s)

    # slot 1, then the dead PROGRAM steps over slots 2 and 3 to slot 4
    program(s, second.node_id, random_repair(s, second))
    word = random_repair(s, third) | 1
    status = program(s, third.node_id, word)
    if s.fuse.slot != 4 or s.fuse.end != 4:
        raise ScenarioError('the dead PROGRAM used slot %d, end %d'
                            % (s.fuse.slot, s.fuse.end))
    if not (status >> FS_VERIFY & 1 and status >> FS_DONE & 1):
        raise ScenarioError('the model set no VERIFY_FAIL and DONE')

    # the same record again lands in slot 4, and a RELOAD applies it
    word = random_repair(s, third) | 2
    program(s, third.node_id, word)
    if s.fuse.slot != 4 or s.fuse.end != 5:
        raise ScenarioError('the second PROGRAM used slot %d, end %d'
                            % (s.fuse.slot, s.fuse.end))
    reload(s)
    for nd in nds:
        s.reg_read(nd.node_id, RH_REP_LO, 4)
    read_fuse_regs(s)
    if s.fuse.applied_words().get(third.node_id) != word:
        raise ScenarioError('the load did not reach the second record')


def fuse_blank_readback_small8(s):
    _blank_readback(s, 3)


def fuse_blank_readback_small16(s):
    _blank_readback(s, 17)


# ----------------------------------------------------------------------------
# PROGRAM timing
# ----------------------------------------------------------------------------
# End probes, one per PROGRAM, at its last BUSY cycle C or the cycle after:
#   a  FUSE_STATUS read in C, BUSY 1 and DONE 0
#   b  FUSE_STATUS read in C + 1, BUSY 0 and DONE 1
#   c  RELOAD written in C, refused
#   d  RELOAD written in C + 1, accepted
#   e  PROGRAM written in C, refused
#   f  PROGRAM written in C + 1, accepted, which is the next PROGRAM
# and for the PROGRAM that steps over the used tail to FULL, in its last
# check cycle F:
#   g  FUSE_STATUS read in F, BUSY 1 and FULL 0
#   h  FUSE_STATUS read in F + 1, BUSY 0 and FULL 1
def _mid_probes(s, tl_edge):
    """BUSY read at the first cycle a read can reach, then RELOAD and
    PROGRAM refused, and a second read with REFUSED set."""
    read_at(s, tl_edge + s.wpr + 1, FUSE_STATUS)
    tl = timeline(s, tl_edge)
    s.reg_write(0, FUSE_CMD, [FC_RELOAD])
    s.reg_write(0, FUSE_CMD, [FC_PROGRAM])
    s.reg_read(0, FUSE_STATUS, 1)
    if s.now >= tl['busy_last'] - 4 * s.wpr:
        raise ScenarioError('PROGRAM too short for the probes in it')
    if s.fuse.timeline is not tl or s.net.load is not None:
        raise ScenarioError('a command written while busy was taken')
    expect_bit(s, s.fuse.reg_read(FUSE_STATUS), FS_REFUSED, 1, 'mid probes')
    return tl


def _step_probes(s, tl):
    """FUSE_END reads along a run of used slots, in the cycle of a check and
    in the cycle after one by turns, as densely as the packets allow."""
    spacing = 2 * s.wpr
    cycle = s.now + s.wpr + 1
    after = 0
    for check in tl['reads']:
        target = check + after
        if target < cycle:
            continue
        if target > tl['busy_last'] - spacing:
            break
        read_at(s, target, FUSE_END)
        cycle = target + spacing
        after ^= 1


def _timing(s, pulse, probes, full_probe):
    row = s.row
    count = len(probes)
    tail = 3 + count
    if row.slots - tail < 1:
        raise ScenarioError('%d slots leave no used tail' % row.slots)

    # a load after the last blank slot is used would walk the tail too
    if probes[-1] == 'd':
        raise ScenarioError('RELOAD after the last PROGRAM before FULL')

    # record, blank, two used slots, a blank slot per PROGRAM, used tail
    layout = {0: used_slot(s, 0), 2: used_slot(s, 1), 3: used_slot(s, 2)}
    for k in range(tail, row.slots):
        layout[k] = used_slot(s, k % 4)
    s.fuse_image(image_of(row, layout))
    s.fuse_pulse(pulse)
    s.boot()
    s.reg_write(0, FUSE_PULSE, [pulse])
    read_fuse_regs(s)

    nds = hosts(s)
    next_at = None
    for number, probe in enumerate(probes + [full_probe, 'once']):
        nd = nds[number % len(nds)]
        if next_at is None:
            record(s, nd.node_id, random_repair(s, nd))
        edge = program_cmd(s, next_at)
        next_at = None
        if number == 0:
            tl = _mid_probes(s, edge)
        elif probe == 'once':
            read_at(s, edge + s.wpr + 1, FUSE_STATUS)
            tl = timeline(s, edge)
        else:
            tl = timeline(s, edge)
        if number == 1:
            # the end moves past the first used slot at its check
            if tl['steps'] < 1:
                raise ScenarioError('the second PROGRAM steps over no slot')
            read_at(s, tl['reads'][0] + 1, FUSE_END)
        last = tl['busy_last']

        if probe == 'a':
            read_at(s, last, FUSE_STATUS)
        elif probe == 'b':
            read_at(s, last + 1, FUSE_STATUS)
        elif probe == 'c':
            write_at(s, last, FUSE_CMD, [FC_RELOAD])
            s.idle(2)
            if s.net.load is not None:
                raise ScenarioError('RELOAD in the last BUSY cycle was taken')
        elif probe == 'd':
            write_at(s, last + 1, FUSE_CMD, [FC_RELOAD])
            s.idle(2)
            if s.net.load is None:
                raise ScenarioError('RELOAD after BUSY fell was not taken')
            s.wait_done()
            s.sync()
            read_fuse_regs(s)
            status = s.fuse.reg_read(FUSE_STATUS)
            expect_bit(s, status, FS_BUSY, 0, 'after the load')
            expect_bit(s, status, FS_LOADED, 1, 'after the load')
            s.reg_write(0, FUSE_STATUS, [STICKY])
            continue
        elif probe == 'e':
            nxt = nds[(number + 1) % len(nds)]
            record(s, nxt.node_id, random_repair(s, nxt))
            write_at(s, last, FUSE_CMD, [FC_PROGRAM])
            s.idle(1)
            if s.fuse.timeline is not tl:
                raise ScenarioError('PROGRAM in the last BUSY cycle was taken')
        elif probe == 'f':
            nxt = nds[(number + 1) % len(nds)]
            record(s, nxt.node_id, random_repair(s, nxt))
            next_at = last + 1
            continue
        elif probe in 'gh':
            _step_probes(s, tl)
            read_at(s, last if probe == 'g' else last + 1, FUSE_STATUS)
        elif probe == 'once':
            if tl['busy_last'] != edge + 1:
                raise ScenarioError('FULL at once took %d cycles' % (last - edge))
        if probe in 'gh' or probe == 'once':
            if tl['done'] is not None or tl['slot'] is not None:
                raise ScenarioError('the model did not find the array full')
            idle_until(s, max(s.now, last + 2))
            expect_bit(s, s.fuse.reg_read(FUSE_STATUS), FS_FULL, 1, 'FULL')
        wrap_up(s, tl)

    # every record reaches the repair registers
    reload(s)
    for nd in nds:
        s.reg_read(nd.node_id, RH_REP_LO, 4)
    read_fuse_regs(s)
    if s.fuse.end != row.slots:
        raise ScenarioError('the load ended at slot %d' % s.fuse.end)


def fuse_timing_small8(s):
    _timing(s, 1, ['a', 'b', 'c', 'd', 'e', 'f', 'a'], 'g')


def fuse_timing_small16(s):
    _timing(s, 37, ['b', 'a', 'd', 'e', 'f', 'c'], 'h')


def fuse_timing_small32(s):
    _timing(s, 5, ['a', 'b', 'c', 'd', 'e', 'f', 'b'], 'h')


def fuse_timing_chain3(s):
    _timing(s, 2, ['a', 'b'], 'g')


def fuse_timing_system(s):
    _timing(s, 1, ['b', 'd', 'e', 'f', 'a'], 'h')


def fuse_timing_prod(s):
    _timing(s, 3, ['a', 'b', 'f', 'e', 'c'], 'h')
