# ============================================================================
# scenario.py : stimulus builder and case writer for the top-level testbench
# ============================================================================
import os
import random

from . import config as cfg
from . import packets as pk
from .core import CoreModel
from .fuse import FuseModel
from .network import ModelError, Network

# stimulus line codes
ST_WORD = 1
ST_RESET = 2
ST_FAIL = 3
ST_WAIT = 4
ST_END = 5

# scan event codes
EV_SHIFT = 0
EV_CAPTURE = 1
EV_SCAN_EN = 2

# slack added to the watchdog for every load beyond the model's own length
WATCHDOG_SLACK = 2000


class ScenarioError(ValueError):
    pass


class Scenario:
    """Cycle-by-cycle stimulus with the reference model running beside it.

    Set-up (fuse image, stuck fuses, pulse width, cores) comes before the
    first stimulus. Every call that adds stimulus steps the model, so
    self.now is always the next cycle to be driven.
    """

    def __init__(self, config, name, seed=1):
        self.config = config
        self.name = name
        self.seed = seed
        self.row = cfg.row(config)
        if not self.row.ok:
            raise ScenarioError('configuration %d is refused: %s'
                                % (config, ', '.join(self.row.problems)))
        self.rng = random.Random(seed)
        self.image = None
        self.stuck = []
        self.dead = []
        self.pulse = 100
        self.cores = {}
        self.net = None
        self.lines = []
        self.rst_n = 0
        self.gap_prob = 0.0
        self.gap_max = 0
        self.pending_fails = {}
        self.ingress_index = 0
        self.watchdog_extra = 0

    # ------------------------------------------------------------------
    # Set-up
    # ------------------------------------------------------------------
    def _setup_only(self):
        if self.net is not None:
            raise ScenarioError('set-up after the first stimulus')

    def fuse_image(self, words):
        """Fuse words, 32 bits each, word 0 first."""
        self._setup_only()
        words = list(words)
        if len(words) > self.row.fuse_words:
            raise ScenarioError('image longer than the fuse array')
        self.image = words + [0] * (self.row.fuse_words - len(words))

    def fuse_stuck(self, bits):
        """Fuse bits that never blow (stuck at zero)."""
        self._setup_only()
        self.stuck = sorted(set(bits))

    def fuse_dead(self, programs):
        """PROGRAMs, counted from 0, whose pulses blow nothing."""
        self._setup_only()
        self.dead = sorted(set(programs))

    def fuse_pulse(self, cycles):
        """Pulse width the fuse array model expects."""
        self._setup_only()
        self.pulse = cycles

    def core(self, host, lengths, latency=1, seed=0, faults=(), state=None):
        """Core of scan host 'host'; state defaults to random chain contents."""
        self._setup_only()
        nd = self.row.scan_nodes()[host]
        if len(lengths) != nd.chains:
            raise ScenarioError('scan host %d has %d chains' % (host, nd.chains))
        if state is None:
            state = [self.rng.getrandbits(n) for n in lengths]
        core = CoreModel(lengths, latency, seed, faults, state)
        self.cores[host] = core
        return core

    def _start(self):
        if self.net is not None:
            return
        fuse = FuseModel.from_words(self.row, self.image or [], self.stuck,
                                    self.dead)
        self.fuse = fuse
        self.image0 = fuse.image_words()
        self.cores0 = dict((h, (c.lengths, c.latency, c.seed, list(c.faults),
                                list(c.state)))
                           for h, c in self.cores.items())
        self.net = Network(self.row, self.cores, fuse)

    # ------------------------------------------------------------------
    # Cycles
    # ------------------------------------------------------------------
    @property
    def now(self):
        self._start()
        return self.net.cycle

    @property
    def w(self):
        return self.row.w

    @property
    def wpr(self):
        return self.row.wpr

    def _step(self, in_valid=0, data=0):
        self._start()
        if getattr(self, 'finished', False):
            raise ScenarioError('stimulus after the end of the case')
        c = self.net.cycle
        index = -1
        if in_valid:
            data &= (1 << self.w) - 1
            index = self.ingress_index
            self.ingress_index += 1
            self.lines.append((ST_WORD, c, index, 0, 0, data))
        fails = self.pending_fails
        self.pending_fails = {}
        for host, (addr, bits) in sorted(fails.items()):
            self.lines.append((ST_FAIL, c, host, addr, 0, bits))
        try:
            self.net.step(self.rst_n, in_valid, data, fails, index)
        except ModelError as err:
            raise ScenarioError('%s: %s' % (self.name, err))

    def idle(self, cycles=1):
        for _ in range(cycles):
            self._step()

    def fail(self, host, addr, bits):
        """Fail event on repair host 'host' in the next cycle driven."""
        if not 0 <= host < self.row.num_repair:
            raise ScenarioError('no repair host %d' % host)
        if host in self.pending_fails:
            raise ScenarioError('two fail events in one cycle')
        self.pending_fails[host] = (addr & 0xFFFF, bits & ((1 << 72) - 1))

    def reset(self, cycles=4):
        """rst_n low for 'cycles' cycles, then high."""
        self._start()
        if cycles < 1:
            raise ScenarioError('reset of at least one cycle')
        self.rst_n = 0
        self.lines.append((ST_RESET, self.net.cycle, 0, 0, 0, 0))
        self.idle(cycles)
        self.rst_n = 1
        self.lines.append((ST_RESET, self.net.cycle, 1, 0, 0, 0))

    def wait_done(self):
        """Idle until repair_done rises after the load that runs."""
        self._start()
        net = self.net
        start = self.now
        while (net.load is None and self.rst_n
               and (net.release is None or self.now <= net.release + 2)):
            self.idle()
        if net.load is None:
            raise ScenarioError('no load to wait for')
        load = net.load
        rises = net.done_rises
        while net.done_rises == rises:
            self.idle()
            if self.now - start > 1000000:
                raise ScenarioError('load never ended in the model')
        bound = self.fuse.load_bound()
        self.lines.append((ST_WAIT, start, load.rise, load.done_cycle,
                           load.start if load.after_reset else -1, bound))
        self.watchdog_extra += bound + WATCHDOG_SLACK
        net.segment += 1
        if net.segment != load.segment:
            raise ScenarioError('load segment out of step')

    def boot(self, reset_cycles=4, sync=True):
        """Reset, wait for the fuse load and send SYNC."""
        self.reset(reset_cycles)
        self.wait_done()
        self.idle(2)
        if sync:
            self.sync()

    # ------------------------------------------------------------------
    # Words
    # ------------------------------------------------------------------
    def gaps(self, prob, max_gap=3):
        """Random idle cycles before each word from now on."""
        self.gap_prob = prob
        self.gap_max = max_gap

    def word(self, data, gap=None):
        if gap is None:
            gap = 0
            if self.gap_prob and self.rng.random() < self.gap_prob:
                gap = self.rng.randint(1, self.gap_max)
        self.idle(gap)
        self._step(1, data)

    def words(self, values, gap=None):
        for value in values:
            self.word(value, gap)

    def value32(self, value):
        self.words(pk.split(value & 0xFFFFFFFF, self.w))

    # ------------------------------------------------------------------
    # Packets
    # ------------------------------------------------------------------
    def sync(self):
        self.words(pk.sync_words(self.w))

    def header(self, opcode, node=0, index=0, length=0, crc=None):
        if not (0 <= opcode < 16 and 0 <= node < 32 and 0 <= index < 32
                and 0 <= length < 1024):
            raise ScenarioError('header field out of range')
        self.value32(pk.header(opcode, node, index, length, crc))

    def raw_header(self, value):
        self.value32(value)

    def bad_crc_header(self, opcode, node=0, index=0, length=0, flip=0x01):
        if not flip & 0xFF:
            raise ScenarioError('a CRC flip needs a bit in 7:0')
        value = pk.header(opcode, node, index, length)
        self.value32(value ^ ((flip & 0xFF) << 24))

    def reg_write(self, node, index, values):
        if isinstance(values, int):
            values = [values]
        self.header(pk.OP_REG_WRITE, node, index, len(values))
        for value in values:
            self.value32(value)

    def reg_read(self, node, index, length=1, fill=None):
        """REG_READ; the placeholder words are random unless 'fill' is given.
        Returns a handle for values()."""
        self.header(pk.OP_REG_READ, node, index, length)
        first = self.ingress_index
        for _ in range(length * self.wpr):
            value = self.rng.getrandbits(self.w) if fill is None else fill
            self.word(value)
        return (first, length)

    def values(self, handle):
        """32-bit values that leave the egress for a read's payload."""
        self.finish()
        first, length = handle
        out = self._egress_by_index()
        result = []
        for k in range(length):
            words = [out[first + k * self.wpr + i].data for i in range(self.wpr)]
            result.append(pk.join(words, self.w))
        return result

    def _egress_by_index(self):
        return dict((wd.index, wd) for wd in self.net.egress if wd.src == 'in')

    def scan_header(self, frames, restart=False, node=0):
        self.header(pk.OP_SCAN, node, 1 if restart else 0, frames)

    def frame(self, bits, p):
        first = self.ingress_index
        self.words(pk.frame_words(bits, p, self.w))
        return first

    def scan(self, frames, p, restart=False, node=0):
        """SCAN packet with the given frame bit vectors. Returns the index
        of the first ingress word of every frame."""
        self.scan_header(len(frames), restart, node)
        return [self.frame(bits, p) for bits in frames]

    def frame_out(self, first, p):
        """Bits of a frame as it leaves the egress."""
        self.finish()
        out = self._egress_by_index()
        return pk.frame_bits([out[first + i].data for i in range(p)], self.w)

    def accept_cycle(self, index):
        self.finish()
        return self._egress_by_index()[index].accept

    def scan_many(self, frames, p, restart=False):
        """Frames split into SCAN packets of at most 1,023 frames."""
        firsts = []
        for k in range(0, len(frames), 1023):
            firsts += self.scan(frames[k:k + 1023], p, restart and k == 0)
        return firsts

    def frame_format(self, p, c, length):
        self.reg_write(0, pk.R_FRAME, p | (c << 8) | (length << 16))

    # ------------------------------------------------------------------
    # Results
    # ------------------------------------------------------------------
    def _end_cycle(self):
        """Run the model until every word and scan event has settled."""
        net = self.net
        if net.load is not None:
            raise ScenarioError('a load runs at the end without wait_done')
        # the longest capture sequence, T = 2 * 255 + 255 + 1
        settle = self.row.n + 8
        if self.row.num_scan:
            settle = max(settle, 3 * 255 + 8)
        self.idle(settle)

    def finish(self):
        """Run the model to the end of the case; later calls do nothing."""
        self._start()
        if getattr(self, 'finished', False):
            return
        self._end_cycle()
        self.lines.append((ST_END, self.now, 0, 0, 0, 0))
        self.finished = True

    def emit(self, out_dir):
        self.finish()
        net = self.net
        row = self.row
        end = self.now
        self.lines.sort(key=lambda ln: ln[1])
        os.makedirs(out_dir, exist_ok=True)

        def write(name, rows):
            with open(os.path.join(out_dir, name), 'w') as handle:
                for r in rows:
                    handle.write(r + '\n')

        watchdog = end + self.watchdog_extra + 1000
        egress = [wd for wd in net.egress]

        # A load cut by a reset leaves an unknown prefix of its words, so all
        # of them are listed as optional where its first word would be.
        cut = dict((ld.egress_pos, ld) for ld in net.loads if ld.done_cycle == -1)
        rows = []

        def optional(pos):
            ld = cut.get(pos)
            if ld is not None:
                for data in ld.words:
                    rows.append('%d %d %d %d %d %x' % (ld.segment, -1, -1, 2, -1, data))

        for pos, wd in enumerate(egress):
            optional(pos)
            if wd.src == 'fuse' and net.loads[wd.load].done_cycle == -1:
                continue
            cycle = -1 if wd.src == 'fuse' else wd.accept + row.n + 3
            rise = net.loads[wd.load].rise if wd.last else -1
            rows.append('%d %d %d %d %d %x' % (
                wd.segment, cycle, wd.index, 1 if wd.last else 0, rise, wd.data))
        optional(len(egress))
        info = [row.config, row.n, row.w, row.num_scan, row.num_repair, end,
                watchdog, net.done_rises, len(rows), self.ingress_index,
                self.pulse, row.fuse_words]
        write('info.txt', [' '.join(str(v) for v in info)])
        write('stim.txt', ['%d %d %d %d %d %x' % ln for ln in self.lines])
        write('egress.txt', rows)

        rows = []
        for host, events in sorted(net.pin_events.items()):
            for segment, cycle, pins in events:
                values = (pins['row_en'] + pins['row_addr'] + pins['col_en']
                          + pins['col_io'])
                rows.append('%d %d %d %s' % (host, segment, cycle,
                                             ' '.join(str(v) for v in values)))
        write('pins.txt', rows)

        rows = []
        for nd in row.scan_nodes():
            host = net.hosts[nd.node_id]
            for segment, cycle in host.shift_events:
                rows.append('%d %d %d %d %d' % (nd.host_num, EV_SHIFT, segment, cycle, 1))
            for segment, cycle in host.capture_events:
                rows.append('%d %d %d %d %d' % (nd.host_num, EV_CAPTURE, segment, cycle, 1))
            for segment, cycle, value in host.enable_events:
                rows.append('%d %d %d %d %d' % (nd.host_num, EV_SCAN_EN, segment, cycle, value))
        write('scanev.txt', rows)

        rows = []
        for h, (lengths, latency, seed, faults, state) in sorted(self.cores0.items()):
            rows.append('1 %d %d %d 0 0 %x' % (h, len(lengths), latency, seed))
            for c, length in enumerate(lengths):
                rows.append('2 %d %d %d 0 0 0' % (h, c, length))
                for k in range((length + 31) // 32):
                    rows.append('3 %d %d %d 0 0 %x' % (h, c, k, (state[c] >> (32 * k)) & 0xFFFFFFFF))
            for chain, position, level in faults:
                rows.append('4 %d %d %d 0 0 %x' % (h, chain, position, level))
        write('cores.txt', rows)

        rows = []
        for h, core in sorted(self.cores.items()):
            for c, length in enumerate(core.lengths):
                for k in range((length + 31) // 32):
                    rows.append('1 %d %d %d 0 0 %x' % (h, c, k, (core.state[c] >> (32 * k)) & 0xFFFFFFFF))
            rows.append('2 %d %d %d %d %d 0' % (h, core.shifts, core.captures,
                                              core.shift_violations, core.capture_violations))
        write('core_exp.txt', rows)

        # model timeline, for reading failures beside a waveform
        rows = ['E %d %x' % (wd.egress_cycle, wd.data) for wd in egress]
        for nd in row.scan_nodes():
            host = net.hosts[nd.node_id]
            for cycle, scan_in in host.shift_values:
                rows.append('S %d %d %x' % (nd.host_num, cycle, scan_in))
        for cycle, value in net.done_events:
            rows.append('D %d %d' % (cycle, value))
        write('trace.txt', rows)

        write('fuse_image.hex', ['%08x' % v for v in self.image0])
        write('fuse_stuck.txt', ['%d' % b for b in self.stuck])
        write('fuse_dead.txt', ['%d %d' % r for r in self.fuse.dead_pulses])
        write('fuse_exp.hex', ['%08x' % v for v in self.fuse.image_words()])
        return out_dir


# ----------------------------------------------------------------------------
# Scan patterns
# ----------------------------------------------------------------------------
class PatternBuilder:
    """Frames of scan patterns with expected bits from fault-free cores.

    'hosts' maps a scan host number to a dict with offset, compare (0 or 1)
    and care (probability of a care bit, 1.0 by default). The fault-free
    copies start from the cores' present state, so the builder is made
    before the first shift and kept for every later pattern.
    """

    def __init__(self, scenario, p, c, shift_frames, hosts):
        self.s = scenario
        self.p = p
        self.c = c
        self.l = shift_frames
        self.hosts = hosts
        self.rng = scenario.rng
        self.w = scenario.w
        self.good = {}
        self.shift_log = dict((h, []) for h in hosts)
        for h in hosts:
            if h not in scenario.cores:
                raise ScenarioError('scan host %d has no core' % h)
            self.good[h] = scenario.cores[h].copy_good()

    def _field(self, h, scan_in):
        spec = self.hosts[h]
        core = self.good[h]
        ch = core.chains
        mask = (1 << ch) - 1
        leaving = core.shift(scan_in)
        self.shift_log[h].append((scan_in, leaving))
        if not spec.get('compare'):
            return scan_in, ch
        care_prob = spec.get('care', 1.0)
        care = 0
        for c in range(ch):
            if self.rng.random() < care_prob:
                care |= 1 << c
        return (scan_in | ((leaving & mask) << ch) | (care << (2 * ch))), 3 * ch

    def shift_frame(self):
        bits = self.rng.getrandbits(self.p * self.w)
        for h, spec in self.hosts.items():
            ch = self.good[h].chains
            value, width = self._field(h, self.rng.getrandbits(ch))
            offset = spec['offset']
            bits &= ~(((1 << width) - 1) << offset)
            bits |= value << offset
        return bits & ((1 << (self.p * self.w)) - 1)

    def capture_frame(self):
        return self.rng.getrandbits(self.p * self.w)

    def pattern(self):
        frames = [self.shift_frame() for _ in range(self.l)]
        for h in self.hosts:
            self.good[h].capture()
        frames += [self.capture_frame() for _ in range(self.c)]
        return frames

    def patterns(self, count):
        frames = []
        for _ in range(count):
            frames += self.pattern()
        return frames

    def partial(self, shifts):
        """Shift frames of a pattern that will be restarted."""
        return [self.shift_frame() for _ in range(shifts)]


def scan_host_setup(s, host, offset, compare=0, settle=2, wait=4, enable=1):
    """SH_OFFSET, SH_CAPTURE and SH_CTRL of one scan host."""
    node = s.row.scan_nodes()[host].node_id
    s.reg_write(node, pk.R_SH_CTRL, [(enable & 1) | ((compare & 1) << 1),
                                     offset, settle | (wait << 8)])
