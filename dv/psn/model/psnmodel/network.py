# ============================================================================
# network.py : cycle model of the root, the node chain and the egress
# ============================================================================
from collections import deque

from . import packets as pk
from .fuse import FuseModel
from .repair import RepairHostModel
from .scan import ScanHostModel

MASK32 = 0xFFFFFFFF
FRAME_RESET = 0x00010201
ID_TAG = 0xA5

# sideband kinds
KIND_HDR = 0
KIND_DISC = 1
KIND_REG = 2
KIND_SCAN = 3


def zero_pins():
    return {'row_en': [0, 0], 'row_addr': [0, 0], 'col_en': [0, 0],
            'col_io': [0, 0]}


class ModelError(RuntimeError):
    """Stimulus that the specification leaves undefined."""


class Word:
    __slots__ = ('data', 'src', 'index', 'segment', 'load', 'last', 'search',
                 'egress_cycle',
                 'kind', 'id', 'reg', 'pos', 'write', 'fword', 'fend',
                 'capt', 'lshift', 'accept')

    def __init__(self, data, src, index, segment, accept):
        self.data = data
        self.src = src
        self.index = index
        self.segment = segment
        self.accept = accept
        self.load = -1
        self.last = False
        self.search = False
        self.kind = KIND_DISC
        self.id = 0
        self.reg = 0
        self.pos = 0
        self.write = 0
        self.fword = 0
        self.fend = 0
        self.capt = 0
        self.lshift = 0
        self.egress_cycle = -1


class Load:
    def __init__(self, number, start, words, segment, after_reset):
        self.number = number
        self.start = start
        self.words = words
        self.segment = segment
        self.after_reset = after_reset
        self.last_inject = start + len(words)
        self.done_cycle = None
        self.egress_pos = 0
        self.rise = -1


# ----------------------------------------------------------------------------
# Root decoder and registers
# ----------------------------------------------------------------------------
class Root:
    def __init__(self, net):
        self.net = net
        self.row = net.row
        self.wpr = self.row.wpr
        self.reset()

    def reset(self):
        self.status = 0
        self.frame = FRAME_RESET
        self.state = 'search'
        self.window = deque(maxlen=self.wpr)
        self.header_words = []
        self.remaining = 0
        self.packet = None
        self.count = 0
        self.active = (1, 2, 1)
        self.status_set = 0
        self.status_clear = 0
        self.pending = None
        self.write_buf = []
        self.snapshot = 0
        self.payload_index = 0

    # registers
    def root_id(self):
        row = self.row
        return (row.n & 0x1F) | (row.num_scan << 8) | (row.w << 16) | (ID_TAG << 24)

    def read(self, idx):
        if idx == pk.R_ROOT_ID:
            return self.root_id()
        if idx == pk.R_ROOT_STATUS:
            return self.status
        if idx == pk.R_FRAME:
            return self.frame
        if idx >= 16:
            return self.net.fuse.reg_read(idx) & MASK32
        return 0

    def write(self, idx, value):
        """Write taking effect at the end of the decode cycle."""
        if idx >= 16:
            self.pending = ('fuse', idx, value)
        elif idx == pk.R_ROOT_STATUS:
            self.status_clear |= value & 0xFF
        elif idx == pk.R_FRAME:
            p = value & 0x7F
            c = (value >> 8) & 0x1F
            length = (value >> 16) & 0xFFFF
            if 1 <= p <= 64 and 2 <= c <= 16 and length >= 1:
                self.pending = ('frame', p | (c << 8) | (length << 16))
            else:
                self.flag(pk.ST_FORMAT)
        else:
            self.flag(pk.ST_WRITE)

    def flag(self, bit):
        self.status_set |= 1 << bit

    def end_cycle(self, cycle):
        self.status = (self.status & ~self.status_clear) | self.status_set
        self.status_set = 0
        self.status_clear = 0
        if self.pending:
            if self.pending[0] == 'frame':
                self.frame = self.pending[1]
            else:
                _, idx, value = self.pending
                action = self.net.fuse.reg_write(idx, value)
                if action == 'reload':
                    self.net.start_load(cycle + 1, after_reset=False)
                elif action == 'program':
                    self.net.fuse.start_program(cycle)
            self.pending = None

    # decoder
    def enter_search(self):
        self.state = 'search'
        self.remaining = 0
        self.packet = None

    def decode(self, cycle, word):
        if word.search:
            self.enter_search()
        self.window.append(word.data)
        if self.state == 'search':
            word.kind = KIND_DISC
            if (len(self.window) == self.wpr
                    and pk.join(list(self.window), self.row.w) == pk.SYNC_HEADER):
                self.state = 'header'
                self.header_words = []
            return
        if self.state == 'header':
            word.kind = KIND_HDR
            self.header_words.append(word.data)
            if len(self.header_words) == self.wpr:
                self.header(cycle, pk.join(self.header_words, self.row.w))
            return
        self.payload(cycle, word)

    def header(self, cycle, value):
        self.header_words = []
        if not pk.crc_ok(value):
            self.flag(pk.ST_CRC)
            self.enter_search()
            return
        f = pk.fields(value)
        op, node, index, length = f['opcode'], f['node'], f['index'], f['length']
        n = self.row.n
        wpr = self.wpr
        self.payload_index = 0
        if op == pk.OP_SYNC:
            if value == pk.SYNC_HEADER:
                self.state = 'header'
                return
            self.flag(pk.ST_OPCODE)
            self.start_payload(('discard',), length)
        elif op in (pk.OP_REG_WRITE, pk.OP_REG_READ):
            write = op == pk.OP_REG_WRITE
            if not write and node == pk.BCAST:
                self.flag(pk.ST_BCAST_READ)
                self.start_payload(('discard',), length * wpr)
            elif index + length > 32:
                self.flag(pk.ST_LENGTH)
                self.start_payload(('discard',), length * wpr)
            elif n < node < pk.BCAST:
                self.flag(pk.ST_ABSENT)
                self.start_payload(('discard',), length * wpr)
            else:
                self.start_payload(('reg', node, index, write), length * wpr)
        elif op == pk.OP_SCAN:
            frame = self.frame
            p = frame & 0x7F
            c = (frame >> 8) & 0x1F
            shift_frames = (frame >> 16) & 0xFFFF
            self.active = (p, c, shift_frames)
            restart = index & 1
            self.start_payload(('scan', restart), length * p)
        else:
            self.flag(pk.ST_OPCODE)
            self.start_payload(('discard',), length)

    def start_payload(self, packet, words):
        self.packet = packet
        self.remaining = words
        self.state = 'payload' if words else 'header'

    def payload(self, cycle, word):
        packet = self.packet
        i = self.payload_index
        self.payload_index += 1
        self.remaining -= 1
        if packet[0] == 'discard':
            word.kind = KIND_DISC
        elif packet[0] == 'reg':
            _, node, index, write = packet
            word.kind = KIND_REG
            word.id = node
            word.reg = index + i // self.wpr
            word.pos = i % self.wpr
            word.write = 1 if write else 0
            if node == 0:
                self.root_access(cycle, word)
        else:
            p, c, shift_frames = self.active
            word.kind = KIND_SCAN
            word.fword = i % p
            word.fend = 1 if word.fword == p - 1 else 0
            if word.fword == 0 and i == 0 and packet[1]:
                self.count = 0
            word.capt = 1 if self.count >= shift_frames else 0
            word.lshift = 1 if self.count == shift_frames - 1 else 0
            if word.fend:
                self.count += 1
                if self.count >= shift_frames + c:
                    self.count = 0
        if self.remaining == 0:
            self.state = 'header'
            self.packet = None

    def root_access(self, cycle, word):
        w = self.row.w
        mask = (1 << w) - 1
        if word.write:
            if word.pos == 0:
                self.write_buf = []
            self.write_buf.append(word.data)
            if word.pos == self.wpr - 1:
                self.write(word.reg, pk.join(self.write_buf, w))
        else:
            if word.pos == 0:
                self.snapshot = self.read(word.reg)
            word.data = (self.snapshot >> (w * word.pos)) & mask


# ----------------------------------------------------------------------------
# Network
# ----------------------------------------------------------------------------
class Network:
    def __init__(self, row, cores=None, fuse=None):
        self.row = row
        self.n = row.n
        self.w = row.w
        self.wpr = row.wpr
        self.fuse = fuse if fuse is not None else FuseModel(row)
        self.cores = dict(cores or {})
        self.hosts = [None]
        for nd in row.nodes:
            if nd.kind == 'scan':
                core = self.cores.get(nd.host_num)
                self.hosts.append(ScanHostModel(nd, row.w, core))
            else:
                self.hosts.append(RepairHostModel(nd))
        self.root = Root(self)
        self.cycle = 0
        self.segment = 0
        self.rst_low = True
        self.release = None
        self.pipe = [None] * (self.n + 1)
        self.out_q = deque()
        self.accepted = None
        self.search_next = False
        self.load = None
        self.loads = []
        self.repair_done = 0
        self.done_events = []
        self.done_rises = 0
        self.ingress_count = 0
        self.egress = []
        self.pin_events = dict((nd.host_num, []) for nd in row.repair_nodes())
        self.last_pins = dict((nd.host_num, zero_pins())
                              for nd in row.repair_nodes())
        self.node_buf = [[] for _ in range(self.n + 1)]
        self.node_snap = [0] * (self.n + 1)
        self.dropped = 0

    # ------------------------------------------------------------------
    # Helpers
    # ------------------------------------------------------------------
    def in_reset(self, cycle):
        return self.rst_low or self.release is None or cycle < self.release + 2

    def load_active(self, cycle):
        ld = self.load
        return ld is not None and ld.start <= cycle <= ld.last_inject

    def scan_host(self, host_num):
        for nd in self.row.nodes:
            if nd.kind == 'scan' and nd.host_num == host_num:
                return self.hosts[nd.node_id]
        raise KeyError(host_num)

    def repair_host(self, host_num):
        for nd in self.row.nodes:
            if nd.kind == 'repair' and nd.host_num == host_num:
                return self.hosts[nd.node_id]
        raise KeyError(host_num)

    def start_load(self, start, after_reset):
        if self.load is not None:
            raise ModelError('load started while another runs')
        words = self.fuse.load()
        self.load = Load(len(self.loads), start, words, self.segment + 1,
                         after_reset)
        self.load.egress_pos = len(self.egress)
        self.loads.append(self.load)
        if self.repair_done:
            self.done_events.append((start, 0))
        self.repair_done = 0

    def _sample_pins(self, nd, cycle, segment):
        host = self.hosts[nd.node_id]
        pins = host.pins(cycle)
        if pins != self.last_pins[nd.host_num]:
            self.pin_events[nd.host_num].append((segment, cycle, pins))
            self.last_pins[nd.host_num] = pins

    # ------------------------------------------------------------------
    # Reset
    # ------------------------------------------------------------------
    def _assert_reset(self, cycle):
        self.rst_low = True
        self.release = None
        self.pipe = [None] * (self.n + 1)
        self.out_q.clear()
        self.accepted = None
        self.search_next = False
        if self.load is not None and self.load.done_cycle is None:
            self.load.done_cycle = -1
        self.load = None
        if self.repair_done:
            self.done_events.append((cycle, 0))
        self.repair_done = 0
        self.root.reset()
        self.node_buf = [[] for _ in range(self.n + 1)]
        for nd in self.row.nodes:
            host = self.hosts[nd.node_id]
            if nd.kind == 'scan':
                host.reset(cycle, self.segment)
            else:
                zero = zero_pins()
                if self.last_pins[nd.host_num] != zero:
                    self.pin_events[nd.host_num].append((self.segment, cycle, zero))
                self.last_pins[nd.host_num] = zero

    def _release_done(self, cycle):
        """Last reset cycle: hosts and the fuse registers restart."""
        for nd in self.row.repair_nodes():
            self.hosts[nd.node_id].reset(cycle)
        self.fuse.reset()

    # ------------------------------------------------------------------
    # One cycle
    # ------------------------------------------------------------------
    def step(self, rst_n=1, in_valid=0, in_data=0, fails=None, index=-1):
        c = self.cycle
        self.cycle += 1
        if not rst_n:
            if not self.rst_low:
                self._assert_reset(c)
            return 'reset'
        if self.rst_low:
            self.rst_low = False
            self.release = c
        if c < self.release + 2:
            if c == self.release + 1:
                self._release_done(c)
            return 'reset'
        if c == self.release + 2:
            self.start_load(c, after_reset=True)
        self.fuse.advance(c, self.load is not None)

        # root decode, then the chain
        leaving = self.pipe[self.n]
        if leaving is not None:
            self.out_q.append((c + 1, leaving))
        word = self.accepted
        self.accepted = None
        if word is not None:
            self.root.decode(c, word)
        self.pipe = [word] + self.pipe[:-1]
        for j in range(1, self.n + 1):
            if self.pipe[j] is not None:
                self._node(j, c, self.pipe[j])

        # egress
        while self.out_q and self.out_q[0][0] == c:
            _, out = self.out_q.popleft()
            out.egress_cycle = c
            self.egress.append(out)
            if out.last:
                self.done_events.append((c, 1))
                self.repair_done = 1
                self.loads[out.load].rise = self.done_rises
                self.done_rises += 1
                self.loads[out.load].done_cycle = c
                self.load = None

        # fail events
        for host_num, (addr, bits) in (fails or {}).items():
            self.repair_host(host_num).fail_event(c, addr, bits)

        # edge c
        for nd in self.row.scan_nodes():
            self.hosts[nd.node_id].end_cycle(c)
        self.root.end_cycle(c)

        # ingress
        ld = self.load
        if ld is not None and ld.start < c <= ld.last_inject:
            k = c - ld.start - 1
            inj = Word(ld.words[k], 'fuse', -1, ld.segment, c)
            inj.load = ld.number
            inj.search = k == 0
            inj.last = k == len(ld.words) - 1
            self.accepted = inj
            if inj.last:
                self.search_next = True
            if in_valid:
                self._drop(c)
        elif in_valid:
            if self.load_active(c):
                self._drop(c)
            elif ld is not None:
                raise ModelError('ingress word in cycle %d, after the load '
                                 'injection and before repair_done' % c)
            else:
                wd = Word(in_data, 'in', index, self.segment, c)
                wd.search = self.search_next
                self.search_next = False
                self.accepted = wd
                self.ingress_count += 1
        return 'ok'

    def _drop(self, c):
        self.root.flag(pk.ST_DROP)
        self.search_next = True
        self.dropped += 1

    # ------------------------------------------------------------------
    # Node j
    # ------------------------------------------------------------------
    def _node(self, j, c, word):
        nd = self.row.nodes[j - 1]
        host = self.hosts[j]
        w = self.w
        if word.kind == KIND_REG:
            bcast = word.id == pk.BCAST
            if not (word.id == j or (bcast and word.write)):
                return
            if word.write:
                if word.pos == 0:
                    self.node_buf[j] = []
                self.node_buf[j].append(word.data)
                if word.pos != self.wpr - 1:
                    return
                value = pk.join(self.node_buf[j], w)
                if nd.kind == 'scan':
                    host.reg_write(c, word.reg, value, bcast, word.segment)
                else:
                    if bcast and word.reg < 16:
                        return
                    host.reg_write(c, word.reg, value, bcast)
                    self._sample_pins(nd, c + 1, word.segment)
            else:
                if word.pos == 0:
                    self.node_snap[j] = host.reg_read(c, word.reg) & MASK32
                word.data = (self.node_snap[j] >> (w * word.pos)) & ((1 << w) - 1)
        elif word.kind == KIND_SCAN and nd.kind == 'scan':
            word.data = host.frame_word(c, word.data, word.fword, word.fend,
                                        word.capt, word.lshift, word.segment)
