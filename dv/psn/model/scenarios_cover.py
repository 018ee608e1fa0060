# ============================================================================
# scenarios_cover.py : top-level scenarios for cover points and holes
# ============================================================================
from psnmodel import packets as pk
from psnmodel.fuse import FC_RELOAD, FUSE_CMD, FUSE_END, FUSE_PULSE, FUSE_SLOT, FUSE_STATUS, slot_value
from psnmodel.repair import RH_CMD, RH_STATUS
from psnmodel.scenario import PatternBuilder, ScenarioError, scan_host_setup

import scenarios_net as net
import scenarios_repair as rep

SETTLE = 2
WAIT = 4


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
def _run(s, hosts, p, c, shift_frames, patterns=2):
    """Set the hosts up, send patterns and two frames, read the statuses."""
    s.frame_format(p, c, shift_frames)
    for h, spec in hosts.items():
        scan_host_setup(s, h, spec['offset'], spec['compare'], SETTLE, WAIT)
    s.idle(SETTLE + 2)
    builder = PatternBuilder(s, p, c, shift_frames, hosts)
    s.scan(builder.patterns(patterns) + builder.partial(2), p, restart=True)
    s.idle(2 * SETTLE + WAIT + 4)
    for h in hosts:
        s.reg_read(net.scan_node(s, h), pk.R_SH_STATUS, 5)


def _min_captures(p):
    return max(2, -(-(2 * SETTLE + WAIT + 1) // p))


# ----------------------------------------------------------------------------
# Field shapes
# ----------------------------------------------------------------------------
def _field_shapes(s):
    """Host 0's field straddles two words, host 1's ends on a word's last
    bit, first in unload mode and then in compare mode."""
    net.default_cores(s, 1)
    s.boot()
    w = s.w
    scan = s.row.scan_nodes()
    for compare in (0, 1):
        widths = [(3 if compare else 1) * nd.chains for nd in scan[:2]]
        first = w - 2
        last = first + widths[0] - 1
        words = -(-(last + 1 + widths[1]) // w)
        second = words * w - widths[1]
        hosts = {0: {'offset': first, 'compare': compare},
                 1: {'offset': second, 'compare': compare}}
        p = words + 1
        _run(s, hosts, p, _min_captures(p), 3)
    net.read_status(s)


def cover_fields_w8(s):
    _field_shapes(s)


def cover_fields_w16(s):
    _field_shapes(s)


def cover_fields_w32(s):
    _field_shapes(s)


# ----------------------------------------------------------------------------
# Frame format limits
# ----------------------------------------------------------------------------
def cover_c16_compare(s):
    """Patterns of 16 capture frames in compare mode."""
    net.default_cores(s, 2)
    s.boot()
    hosts, end = net.scan_layout(s, 1)
    p = net.frame_words_for(s, end + 1)
    _run(s, hosts, p, 16, 3, patterns=3)
    net.read_status(s)


# ----------------------------------------------------------------------------
# Fuse list
# ----------------------------------------------------------------------------
def _fuse_skips_full(s):
    """A list that ends early at a blank slot, with used slots behind it.
    The first PROGRAM fills the blank slot, the second steps over every
    later slot to FULL, and RELOAD then skips a slot of every kind."""
    row = s.row
    nodes = rep.hosts(s)
    scan = row.scan_nodes()
    good = [slot_value(row, nd.node_id, rep.random_repair(s, nd)) for nd in nodes]
    word = rep.random_repair(s, nodes[0])
    slots = {
        0: slot_value(row, scan[0].node_id, word),
        2: slot_value(row, pk.BCAST, word),
        3: slot_value(row, 0, word),
        4: slot_value(row, row.n + 1, word),
        5: good[0] ^ 2,
        6: good[-1] & ~1,
    }
    for index in range(7, row.slots):
        slots[index] = good[index % len(good)]
    value = 0
    for index, slot in slots.items():
        value |= slot << (index * row.slot_bits)
    s.fuse_image([(value >> (32 * k)) & 0xFFFFFFFF for k in range(row.fuse_words)])
    s.fuse_pulse(8)
    s.boot()
    rep.set_pulse(s, 8)
    s.reg_read(0, FUSE_STATUS, 1)
    s.reg_read(0, FUSE_END, 1)

    # slot 1 is filled, then no blank slot is left behind the end
    rep.program(s, nodes[0].node_id, rep.random_repair(s, nodes[0]))
    status = rep.program(s, nodes[-1].node_id, rep.random_repair(s, nodes[-1]))
    if not status >> rep.FS_FULL & 1:
        raise ScenarioError('the model did not step to FULL')

    # a load reads every slot
    s.reg_write(0, FUSE_CMD, [FC_RELOAD])
    s.idle(2)
    s.wait_done()
    s.idle(2)
    s.sync()
    s.reg_read(0, FUSE_STATUS, 1)
    s.reg_read(0, FUSE_END, 1)
    s.reg_write(0, FUSE_STATUS, [0x3FC])
    for nd in nodes:
        rep.read_repair(s, nd)

    # refused writes
    s.reg_write(0, FUSE_PULSE, [0])
    s.reg_write(0, FUSE_END, [5])
    s.reg_write(0, FUSE_SLOT, [5])
    s.reg_write(0, 24, [1, 2, 3, 4, 5, 6, 7, 8])
    s.reg_read(0, FUSE_STATUS, 8)
    s.reg_read(0, 24, 8)


def cover_fuse_skips_full(s):
    _fuse_skips_full(s)


def cover_fuse_skips_full_prod(s):
    _fuse_skips_full(s)


# ----------------------------------------------------------------------------
# Repair host refusals
# ----------------------------------------------------------------------------
def cover_rh_refusals(s):
    """RH_CMD writes with two command bits and with bits above 3, to one
    host and by broadcast, then CLEAR."""
    s.boot()
    nodes = rep.hosts(s)
    s.reg_write(nodes[0].node_id, RH_CMD, [0x3])
    rep.read_host(s, nodes[0])
    s.reg_write(pk.BCAST, RH_CMD, [0x0])
    s.reg_write(pk.BCAST, RH_CMD, [0x10])
    s.reg_write(nodes[-1].node_id, RH_CMD, [0x8000_0002])
    for nd in nodes:
        s.reg_read(nd.node_id, RH_STATUS, 1)
    s.reg_write(pk.BCAST, RH_CMD, [0x1])
    for nd in nodes:
        s.reg_read(nd.node_id, RH_STATUS, 1)
    net.read_status(s)
