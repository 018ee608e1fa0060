# ============================================================================
# scenarios_gate.py : top-level scenario shared by RTL and netlist runs
# ============================================================================
from psnmodel import packets as pk
from psnmodel.fuse import FC_RELOAD, FUSE_CMD, FUSE_END, FUSE_PULSE, FUSE_STATUS
from psnmodel.repair import (
    CMD_CLEAR, CMD_TRANSFER, RH_CMD, RH_CTRL, RH_LOAD_LO, RH_REP_LO, RH_STATUS, ST_ROWS_LSB,
    ST_COLS_LSB)
from psnmodel.scenario import PatternBuilder, ScenarioError, scan_host_setup

import scenarios_net as net
import scenarios_repair as rep

MASK32 = 0xFFFFFFFF
BCAST = pk.BCAST
PULSE = 24


# ----------------------------------------------------------------------------
# Steps
# ----------------------------------------------------------------------------
def _fuse_records(s):
    """Two records per repair host, the second overriding the first, and one
    record naming a scan host that the load skips."""
    records = []
    for nd in rep.hosts(s):
        records.append((nd.node_id, rep.random_repair(s, nd)))
    records.append((net.scan_node(s, 0), rep.random_repair(s, rep.hosts(s)[0])))
    for nd in rep.hosts(s):
        records.append((nd.node_id, rep.random_repair(s, nd)))
    return records


def _register_access(s):
    net.read_root(s)
    for nd in s.row.nodes:
        net.read_node(s, nd.node_id)

    # writable registers of every node, read back
    for nd in s.row.nodes:
        if nd.kind == 'scan':
            s.reg_write(nd.node_id, pk.R_SH_CTRL,
                        [2, s.rng.getrandbits(11), s.rng.getrandbits(16)])
        else:
            s.reg_write(nd.node_id, RH_CTRL, [1])
            for index in (RH_REP_LO, RH_LOAD_LO):
                word = net.random_repair_word(s, nd)
                s.reg_write(nd.node_id, index, [word & MASK32, word >> 32])
    s.reg_write(0, pk.R_FRAME, 5 | (3 << 8) | (77 << 16))
    s.reg_write(0, FUSE_PULSE, [PULSE])
    s.reg_write(BCAST, pk.R_SH_CAPTURE, [0x0000_0310])
    s.reg_write(BCAST, RH_CTRL, [0])
    net.read_root(s)
    for nd in s.row.nodes:
        net.read_node(s, nd.node_id)

    # the analysis below starts from empty repair registers
    for nd in rep.hosts(s):
        s.reg_write(nd.node_id, RH_REP_LO, [0, 0])
        rep.read_repair(s, nd)


def _scan_compare(s):
    hosts, end = net.scan_layout(s, 1)
    p = net.frame_words_for(s, end + 3)
    shift_frames = max(nd.chains for nd in s.row.scan_nodes()) + 2
    settle, wait = 2, 4
    c = max(2, -(-(2 * settle + wait + 1) // p))
    s.frame_format(p, c, shift_frames)
    for h, spec in hosts.items():
        scan_host_setup(s, h, spec['offset'], 1, settle, wait)
    s.idle(settle + 2)
    builder = PatternBuilder(s, p, c, shift_frames, hosts)
    s.scan(builder.patterns(4), p, restart=True)
    s.scan(builder.partial(shift_frames), p)
    s.idle(3 * 255)
    for h in hosts:
        s.reg_read(net.scan_node(s, h), pk.R_SH_STATUS, 5)
    net.read_status(s)


def _repair_flow(s):
    rep.start_analysis(s)
    for nd in rep.hosts(s):
        rep.read_host(s, nd)

    # fail events, one repairable map per memory
    maps = dict((nd.host_num, rep.random_map(s, nd, True)) for nd in rep.hosts(s))
    rep.drive(s, maps, gap_prob=0.3)
    rep.settle(s)
    for nd in rep.hosts(s):
        if not rep.expect_status(s, nd, maps[nd.host_num]):
            raise ScenarioError('node %d found unrepairable' % nd.node_id)
        rep.read_host(s, nd)

    # solution into the repair registers
    s.reg_write(BCAST, RH_CMD, [CMD_TRANSFER])
    rep.settle(s)
    words = {}
    used = {}
    for nd in rep.hosts(s):
        rep.read_host(s, nd)
        rep.read_repair(s, nd)
        words[nd.node_id] = rep.host_model(s, nd).repair_word(s.now)
        if not words[nd.node_id]:
            raise ScenarioError('node %d took no spare' % nd.node_id)
        status = rep.host_model(s, nd).reg_read(s.now, RH_STATUS)
        used[nd.node_id] = (status >> ST_ROWS_LSB & 3) + (status >> ST_COLS_LSB & 3)

    # records appended behind the loaded list
    for nd in rep.hosts(s):
        rep.program(s, nd.node_id, words[nd.node_id])

    # RELOAD restores a repair register cleared after the program
    first = rep.hosts(s)[0]
    s.reg_write(first.node_id, RH_REP_LO, [0, 0])
    rep.read_repair(s, first)
    s.reg_write(0, FUSE_CMD, [FC_RELOAD])
    s.idle(2)
    s.wait_done()
    s.idle(2)
    s.sync()
    for nd in rep.hosts(s):
        rep.read_repair(s, nd)
        if rep.host_model(s, nd).repair_word(s.now) != words[nd.node_id]:
            raise ScenarioError('node %d lost its repair over RELOAD' % nd.node_id)
    s.reg_read(0, FUSE_STATUS, 1)
    s.reg_read(0, FUSE_END, 1)

    # the same fails again, covered by the reloaded spares
    s.reg_write(BCAST, RH_CMD, [CMD_CLEAR])
    rep.settle(s)
    rep.drive(s, maps)
    rep.settle(s)
    for nd in rep.hosts(s):
        if not rep.expect_status(s, nd, maps[nd.host_num], words[nd.node_id]):
            raise ScenarioError('node %d unrepairable after RELOAD' % nd.node_id)
        rep.read_host(s, nd)
        status = rep.host_model(s, nd).reg_read(s.now, RH_STATUS)
        if (status >> ST_ROWS_LSB & 3) + (status >> ST_COLS_LSB & 3) != used[nd.node_id]:
            raise ScenarioError('node %d took another spare' % nd.node_id)


# ----------------------------------------------------------------------------
# Layout row, every unit kind
# ----------------------------------------------------------------------------
def gate_layout(s):
    s.fuse_image(rep.image_with(s.row, _fuse_records(s)))
    s.fuse_pulse(PULSE)
    faults = {0: [(0, 1, 1), (5, 0, 1)], 1: [(1, 2, 1), (3, 0, 1)]}
    net.default_cores(s, 1, faults)

    # load with records after the first reset
    s.boot()
    for nd in rep.hosts(s):
        rep.read_repair(s, nd)
    s.reg_read(0, FUSE_STATUS, 1)
    s.reg_read(0, FUSE_END, 1)

    _register_access(s)
    _scan_compare(s)
    _repair_flow(s)
