# ============================================================================
# scenarios_rows.py : top-level scenarios of the scan-only row
# ============================================================================
import scenarios_net as net
from psnmodel import packets as pk
from psnmodel.fuse import (
    FC_PROGRAM, FC_RELOAD, FUSE_CMD, FUSE_END, FUSE_NODE, FUSE_PULSE, FUSE_SLOT, FUSE_STATUS,
    slot_value)
from psnmodel.scenario import ScenarioError

MASK32 = 0xFFFFFFFF
BCAST = pk.BCAST

# extra cycles granted to a PROGRAM beyond its pulses and reads
PROGRAM_SLACK = 300


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
def need_scan_only(s):
    if s.row.num_repair:
        raise ScenarioError('%s needs a row without repair hosts, row %d has %d'
                            % (s.name, s.config, s.row.num_repair))


def read_fuse_regs(s):
    s.reg_read(0, FUSE_CMD, 8)


def image_with(row, slots):
    """Fuse words holding the given slot values from slot 0."""
    value = 0
    for k, slot in enumerate(slots):
        value |= slot << (k * row.slot_bits)
    return [(value >> (32 * k)) & MASK32 for k in range(row.fuse_words)]


def program(s, node_id, word):
    """PROGRAM of one record, then its status, slot and end of list."""
    index, order = s.fuse.program_order(node_id, word)
    per_slot = (s.row.slot_bits // 32 + 2) * (s.row.rdlat + 2)
    checked = (index if index is not None else s.row.slots) - s.fuse.end + 1
    wait = len(order) * (s.fuse.pulse + 8) + checked * per_slot + PROGRAM_SLACK
    s.reg_write(0, FUSE_NODE, [node_id, word & MASK32, word >> 32])
    s.reg_write(0, FUSE_CMD, [FC_PROGRAM])
    s.idle(wait)
    s.reg_read(0, FUSE_STATUS, 1)
    s.reg_read(0, FUSE_SLOT, 1)
    s.reg_read(0, FUSE_END, 1)
    s.reg_write(0, FUSE_STATUS, [0x3FC])


def reload(s):
    s.reg_write(0, FUSE_CMD, [FC_RELOAD])
    s.idle(2)
    s.wait_done()
    s.idle(2)
    s.sync()


# ----------------------------------------------------------------------------
# Blank load and register access
# ----------------------------------------------------------------------------
def regs_scanonly(s):
    need_scan_only(s)
    s.boot()
    net.read_root(s)
    for nd in s.row.scan_nodes():
        net.read_node(s, nd.node_id)

    # writable registers of both hosts and the root
    for nd in s.row.scan_nodes():
        s.reg_write(nd.node_id, pk.R_SH_CTRL,
                    [2, s.rng.getrandbits(11), s.rng.getrandbits(16)])
    s.reg_write(0, pk.R_FRAME, 4 | (5 << 8) | (33 << 16))
    s.reg_write(0, FUSE_PULSE, [0x1234])

    # broadcasts to the scan range and to the empty repair range
    s.reg_write(BCAST, pk.R_SH_CAPTURE, [0x0000_0503])
    s.reg_write(BCAST, 17, [1])
    s.reg_write(BCAST, 24, [0xFFFF_FFFF, 0xFFFF_FFFF])
    for nd in s.row.scan_nodes():
        net.read_node(s, nd.node_id)
    net.read_root(s)

    # host errors, then CLEAR of one host only
    first = net.scan_node(s, 0)
    second = net.scan_node(s, 1)
    s.reg_write(first, pk.R_SH_ID, [0])
    s.reg_write(second, 17, [1])
    s.reg_write(second, pk.R_SH_CMD, [2])
    s.reg_read(first, pk.R_SH_STATUS, 1)
    s.reg_read(second, pk.R_SH_STATUS, 1)
    s.reg_write(second, pk.R_SH_CMD, [1])
    s.reg_read(first, pk.R_SH_STATUS, 1)
    s.reg_read(second, pk.R_SH_STATUS, 1)

    # the first absent identifier, and a write to a read-only root register
    s.reg_write(s.row.n + 1, 0, [0x5A5A_5A5A])
    s.reg_write(0, pk.R_ROOT_ID, [0])
    net.read_status(s)
    net.clear_status(s)
    net.read_status(s)
    read_fuse_regs(s)
    return s


# ----------------------------------------------------------------------------
# Compare mode with faulty cores
# ----------------------------------------------------------------------------
def scan_faulty_scanonly(s):
    need_scan_only(s)
    faults = {0: [(0, 2, 1), (5, 0, 0), (7, 1, 1)], 1: [(2, 1, 0), (0, 3, 1)]}
    net.run_patterns(s, compare=1, patterns=3, packets=2, faults=faults, care=0.8)
    for nd in s.row.scan_nodes():
        s.reg_read(nd.node_id, pk.R_SH_SHIFTS, 4)
    return s


# ----------------------------------------------------------------------------
# Fuse records that name no repair host
# ----------------------------------------------------------------------------
def fuse_scanonly(s):
    """Slots naming a scan host, the broadcast identifier and an absent node
    are skipped, and so are an interrupted slot and one of bad parity."""
    need_scan_only(s)
    row = s.row
    slots = [
        slot_value(row, net.scan_node(s, 0), 1),
        slot_value(row, BCAST, 0),
        slot_value(row, row.n + 1, 1),
        slot_value(row, net.scan_node(s, 1), 1) & ~1,
        slot_value(row, net.scan_node(s, 1), 0) ^ 2,
    ]
    s.fuse_image(image_with(row, slots))
    s.fuse_pulse(12)
    s.boot()
    read_fuse_regs(s)
    s.reg_write(0, FUSE_PULSE, [12])
    s.reg_write(0, FUSE_STATUS, [0x3FC])

    # PROGRAM is not refused for a node that is not a repair host
    program(s, net.scan_node(s, 1), 1)
    program(s, 0, 0)
    reload(s)
    read_fuse_regs(s)

    # a reset reloads the same list
    s.boot()
    read_fuse_regs(s)
    return s
