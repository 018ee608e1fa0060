# ============================================================================
# test_network.py : root decode, registers, errors and latency of the model
# ============================================================================
import pytest

from psnmodel import packets as pk
from psnmodel.scenario import Scenario

# ROOT_ID by the specification's rows: N, NS and W with the tag
ROOT_IDS = {0: 0xA5100416, 1: 0xA508020A, 2: 0xA510020A, 3: 0xA520020A,
            4: 0xA5100109, 5: 0xA5080203}
FRAME_RESET = 0x00010201


def booted(config=1, seed=1):
    s = Scenario(config, 'unit', seed)
    s.boot()
    return s


def status(s):
    return s.reg_read(0, pk.R_ROOT_STATUS, 1)


@pytest.mark.parametrize('config', sorted(ROOT_IDS))
def test_root_reset_values(config):
    s = booted(config)
    handle = s.reg_read(0, 0, 3)
    assert s.values(handle) == [ROOT_IDS[config], 0, FRAME_RESET]


@pytest.mark.parametrize('config', [1, 2, 3])
def test_every_word_has_fixed_latency(config):
    s = booted(config)
    s.gaps(0.5, 4)
    for nd in s.row.nodes:
        s.reg_read(nd.node_id, 0, 4)
    s.finish()
    latency = s.row.n + 3
    words = [wd for wd in s.net.egress if wd.src == 'in']
    assert len(words) == s.ingress_index
    assert [wd.index for wd in words] == list(range(s.ingress_index))
    for wd in words:
        assert wd.egress_cycle - wd.accept == latency


def test_scan_host_registers():
    s = booted(2)
    node = s.row.scan_nodes()[1].node_id
    ident = s.reg_read(node, pk.R_SH_ID, 5)
    s.reg_write(node, pk.R_SH_CTRL, [0xFFFF_FFFE, 0xFFFF_FFFF, 0x1234_5678])
    back = s.reg_read(node, pk.R_SH_CTRL, 4)
    assert s.values(ident) == [0xA5100005, 0, 0, 0x402, 0]
    assert s.values(back) == [2, 0x7FF, 0x5678, 0]


def test_broadcast_write_reaches_each_kind():
    s = booted(1)
    s.reg_write(pk.BCAST, pk.R_SH_OFFSET, [0x21])
    reads = [s.reg_read(nd.node_id, pk.R_SH_OFFSET, 1) for nd in s.row.nodes]
    status = [s.reg_read(nd.node_id, 19, 1) for nd in s.row.repair_nodes()]
    for nd, handle in zip(s.row.nodes, reads):
        assert s.values(handle) == [0x21 if nd.kind == 'scan' else 0]
    for handle in status:
        assert (s.values(handle)[0] >> 5) & 1 == 0


def test_write_takes_effect_with_last_word():
    s = booted(1)
    node = s.row.scan_nodes()[0].node_id
    s.reg_write(node, pk.R_SH_OFFSET, [0x3FF])
    s.finish()
    host = s.net.hosts[node]
    assert host.offset == 0x3FF


def test_crc_error_and_resync():
    s = booted(1)
    node = s.row.scan_nodes()[0].node_id
    s.bad_crc_header(pk.OP_REG_WRITE, node, pk.R_SH_OFFSET, 1)
    s.value32(5)
    s.reg_write(node, pk.R_SH_OFFSET, [7])
    first = s.reg_read(node, pk.R_SH_OFFSET, 1)
    s.sync()
    second = s.reg_read(node, pk.R_SH_OFFSET, 1)
    stat = status(s)
    # nothing decoded between the bad header and SYNC: the read passes as is
    s.finish()
    out = s._egress_by_index()
    first_words = [out[first[0] + i] for i in range(s.wpr)]
    assert all(wd.kind == 1 for wd in first_words)
    assert s.values(second) == [0]
    assert s.values(stat) == [1 << pk.ST_CRC]


def test_sync_search_is_aligned_to_words():
    s = booted(1)
    s.bad_crc_header(pk.OP_REG_READ, 1, 0, 1)
    s.word(0xFA)
    s.sync()
    s.reg_write(0, pk.R_ROOT_STATUS, [0xFF])
    stat = status(s)
    assert s.values(stat) == [0]


def test_opcode_errors():
    s = booted(1)
    s.header(0x6, 1, 0, 3)
    s.words([1, 2, 3])
    a = status(s)
    s.reg_write(0, pk.R_ROOT_STATUS, [0xFF])
    s.header(pk.OP_SYNC, 2, 0, 1)
    s.word(9)
    b = status(s)
    assert s.values(a) == [1 << pk.ST_OPCODE]
    assert s.values(b) == [1 << pk.ST_OPCODE]


def test_broadcast_read_discards_payload():
    s = booted(2)
    first = s.reg_read(pk.BCAST, 0, 2, fill=0x1357)
    stat = status(s)
    s.finish()
    out = s._egress_by_index()
    for i in range(2 * s.wpr):
        assert out[first[0] + i].data == 0x1357
    assert s.values(stat) == [1 << pk.ST_BCAST_READ]


def test_length_and_absent_errors():
    s = booted(1)
    s.header(pk.OP_REG_WRITE, 1, 31, 2)
    s.words([0] * (2 * s.wpr))
    a = status(s)
    s.reg_write(0, pk.R_ROOT_STATUS, [0xFF])
    first = s.reg_read(s.row.n + 1, 0, 1, fill=0x5A)
    b = status(s)
    assert s.values(a) == [1 << pk.ST_LENGTH]
    assert s.values(first) == [0x5A5A5A5A]
    assert s.values(b) == [1 << pk.ST_ABSENT]


def test_root_write_errors_and_format():
    s = booted(1)
    s.reg_write(0, pk.R_ROOT_ID, [0])
    a = status(s)
    s.reg_write(0, pk.R_ROOT_STATUS, [0xFF])
    s.reg_write(0, pk.R_FRAME, [65 | (2 << 8) | (1 << 16)])
    b = s.reg_read(0, pk.R_ROOT_STATUS, 2)
    s.reg_write(0, pk.R_FRAME, [64 | (16 << 8) | (0xFFFF << 16)])
    c = s.reg_read(0, pk.R_FRAME, 1)
    assert s.values(a) == [1 << pk.ST_WRITE]
    assert s.values(b) == [1 << pk.ST_FORMAT, FRAME_RESET]
    assert s.values(c) == [0xFFFF1040]


@pytest.mark.parametrize('gap', [0, 20])
def test_status_read_then_clear(gap):
    s = booted(1)
    s.header(0x7, 0, 0, 0)
    a = status(s)
    s.idle(gap)
    s.reg_write(0, pk.R_ROOT_STATUS, [1 << pk.ST_OPCODE])
    s.idle(gap)
    b = status(s)
    assert s.values(a) == [1 << pk.ST_OPCODE]
    assert s.values(b) == [0]


def test_words_during_load_are_dropped():
    s = Scenario(1, 'unit', 1)
    s.reset(2)
    s.idle(3)
    node = s.row.scan_nodes()[0].node_id
    s.sync()
    s.reg_write(node, pk.R_SH_OFFSET, [9])
    sent = s.ingress_index
    s.wait_done()
    s.idle(2)
    s.reg_write(node, pk.R_SH_OFFSET, [3])
    a = s.reg_read(node, pk.R_SH_OFFSET, 1)
    s.sync()
    b = s.reg_read(node, pk.R_SH_OFFSET, 1)
    c = status(s)
    s.finish()
    indices = set(wd.index for wd in s.net.egress if wd.src == 'in')
    assert not indices & set(range(sent))
    assert s.net.dropped == sent
    assert s.values(b) == [0]
    assert s.values(c) == [1 << pk.ST_DROP]
    del a


def test_reset_loses_words_in_flight():
    s = booted(1)
    node = s.row.scan_nodes()[0].node_id
    s.reg_write(node, pk.R_SH_OFFSET, [0x11])
    s.reset(2)
    s.wait_done()
    s.idle(2)
    s.sync()
    a = s.reg_read(node, pk.R_SH_OFFSET, 1)
    s.finish()
    assert s.values(a) == [0]
    assert len(s.net.loads) == 2


def test_frame_write_then_scan_header():
    s = booted(2)
    s.reg_write(0, pk.R_FRAME, [3 | (2 << 8) | (2 << 16)])
    s.scan_header(1, restart=True)
    s.words([0, 0, 0])
    s.finish()
    frame = [wd for wd in s.net.egress if wd.kind == 3]
    assert [wd.fword for wd in frame] == [0, 1, 2]
    assert frame[-1].fend == 1


def _listed_tests():
    import os
    import re
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), '..',
                        'tb', 'tests.mk')
    with open(path) as handle:
        text = handle.read()
    return re.findall(r'^PSN_CONFIG_(\w+)\s*=\s*(\d+)', text, re.M)


@pytest.mark.parametrize('name,config', _listed_tests())
def test_listed_scenario_writes_a_case(name, config, tmp_path):
    import scenarios_net
    s = Scenario(int(config), name, 1)
    getattr(scenarios_net, name)(s)
    s.emit(str(tmp_path))
    net = s.net
    injected = sum(len(ld.words) for ld in net.loads if ld.done_cycle != -1)
    fuse_out = sum(1 for wd in net.egress if wd.src == 'fuse')
    assert fuse_out >= injected
    ingress_out = [wd for wd in net.egress if wd.src == 'in']
    assert len(ingress_out) + net.dropped <= s.ingress_index
    for wd in ingress_out:
        assert wd.egress_cycle - wd.accept == s.row.n + 3
    for name_ in ('info.txt', 'stim.txt', 'egress.txt', 'scanev.txt',
                  'pins.txt', 'cores.txt', 'core_exp.txt', 'fuse_image.hex'):
        assert (tmp_path / name_).exists()
