# ============================================================================
# scenario.py : stimulus builder and case writer for the top-level testbench
# ============================================================================
import os

from . import block as bk
from . import tables
from .block import Block, Inputs, ModelError, Settings
from .core import X, standard_core

# cycles after the last stimulus that the case still compares
TAIL_CYCLES = 8


class ScenarioError(ValueError):
    pass


def hex_digits(bits):
    return max(1, (bits + 3) // 4)


class Scenario:
    """Drives the block model and records the stimulus, the core and every
    output of the model. Every call that drives something moves the model,
    so ``self.now`` is always the next cycle to be driven. ``use_core``
    comes before the first cycle, and a scenario starts with ``reset()``."""

    def __init__(self, config, name='scenario', seed=1):
        self.config = config
        self.name = name
        self.seed = seed
        self.row = tables.row(config)
        if self.row.ring_poly == 0:
            raise ScenarioError('row %s has no tables' % self.row.name)
        self.core = standard_core(self.row)
        self.block = None
        self.now = 1
        self.inputs = Inputs()
        self.stim = []
        self.expect = []
        self.last_pins = None
        self.ch_out_log = []
        self.reads = []
        self.slots = {}
        self.notes = []
        self.xmode_value = 'rand'
        # called at the start of every cycle, before the model moves, so a
        # scenario can drive inputs that follow the run (channel words)
        self.before_tick = None

    # ------------------------------------------------------------------
    # Set-up
    # ------------------------------------------------------------------
    def use_core(self, core):
        if self.block is not None:
            raise ScenarioError('core changed after the first cycle')
        self.core = core

    def _ensure_block(self):
        if self.block is None:
            self.block = Block(self.row, self.core)

    # ------------------------------------------------------------------
    # Cycles
    # ------------------------------------------------------------------
    def _line(self, text):
        self.stim.append((self.now, text))

    def tick(self, apb=None):
        """Drive one cycle and return the model's outputs in it."""
        self._ensure_block()
        if self.before_tick is not None:
            self.before_tick()
        if self.now == 1 and self.inputs.rst_n:
            raise ScenarioError('cycle 1 must drive rst_n low')
        self.inputs.apb = apb
        out = self.block.cycle(self.inputs)
        self.inputs.apb = None
        pins = out.pins()
        if pins != self.last_pins:
            self.expect.append((self.now, pins))
            self.last_pins = pins
        if out.ch_out_valid:
            self.ch_out_log.append((self.now, out.ch_out, out.ch_out_x))
        self.now += 1
        return out

    def idle(self, cycles):
        for _ in range(cycles):
            self.tick()

    def run_to(self, edge):
        """Drive cycles up to and including cycle edge."""
        if edge < self.now - 1:
            raise ScenarioError('cycle %d already driven (now %d)' % (edge, self.now))
        while self.now <= edge:
            self.tick()

    # ------------------------------------------------------------------
    # Inputs
    # ------------------------------------------------------------------
    def set_rst(self, level):
        if level != self.inputs.rst_n or self.now == 1:
            self._line('rst %d' % level)
        self.inputs.rst_n = level

    def set_por(self, level):
        if level != self.inputs.por or self.now == 1:
            self._line('por %d' % level)
        self.inputs.por = level

    def set_func(self, level):
        if level != self.inputs.func or self.now == 1:
            self._line('func %d' % level)
        self.inputs.func = level

    def set_channel(self, valid, word=0):
        word &= (1 << self.row.e) - 1
        if (valid, word) != (self.inputs.ch_valid, self.inputs.ch_word) or self.now == 1:
            self._line('ch %d %x' % (valid, word))
        self.inputs.ch_valid = valid
        self.inputs.ch_word = word

    def fault(self, kind, chain, flop):
        """A fault from this cycle on, for every capture pulse at or after
        its edge."""
        self._ensure_block()
        self.core.set_fault(kind, chain, flop)
        self._line('fault %s %d %d' % (kind, chain, flop))

    def xseed(self, seed):
        self._line('xseed %d' % seed)

    def xmode(self, mode):
        if mode not in ('rand', 'x'):
            raise ScenarioError('X mode %s' % mode)
        self._ensure_block()
        self.block.xmode = mode
        self.xmode_value = mode
        self._line('xmode %s' % mode)

    def check_flop(self, chain, flop):
        """Require the core flop's model value in the coming cycle."""
        self._ensure_block()
        value = self.core.values[chain][flop]
        if value == X:
            raise ScenarioError('flop (%d, %d) is unknown in cycle %d' % (chain, flop, self.now))
        self._line('flop %d %d %d' % (chain, flop, value))
        return value

    # ------------------------------------------------------------------
    # Reset
    # ------------------------------------------------------------------
    def reset(self, low_cycles=3):
        """rst_n low for low_cycles, then high. Returns with self.now at the
        setup cycle of the first possible access (edge r + 2)."""
        if self.now == 1:
            self.set_func(0)
            self.set_por(self.inputs.por)
            self.set_channel(0, 0)
        self.set_rst(0)
        self.idle(low_cycles)
        self.set_rst(1)
        self.release_edge = self.now
        self.tick()
        return self.release_edge

    # ------------------------------------------------------------------
    # APB
    # ------------------------------------------------------------------
    def _access(self, write, addr, data, strb):
        self.tick()
        return self.tick(apb=(write, addr, data, strb))

    def write(self, addr, data, strb=0xF, err=None):
        """APB write; returns pslverr. With err given, the scenario requires
        the model to give that pslverr."""
        access = self.now + 1
        out = self._access(1, addr, data & 0xFFFFFFFF, strb)
        self.stim.append((access, 'apbw %02x %08x %d %d' % (addr, data & 0xFFFFFFFF, strb,
                                                            out.pslverr)))
        if err is not None and out.pslverr != err:
            raise ScenarioError('write %02x at %d: model pslverr %d, scenario wants %d'
                                % (addr, access, out.pslverr, err))
        self.last_access = access
        return out.pslverr

    def read(self, addr, want=None, err=None):
        """APB read checked against the model; returns the value."""
        access = self.now + 1
        out = self._access(0, addr, 0, 0)
        if out.prdata_x:
            raise ScenarioError('read %02x at %d: bits %08x unknown in the model'
                                % (addr, access, out.prdata_x))
        self.stim.append((access, 'apbr %02x %08x %d' % (addr, out.prdata, out.pslverr)))
        if err is not None and out.pslverr != err:
            raise ScenarioError('read %02x at %d: model pslverr %d, scenario wants %d'
                                % (addr, access, out.pslverr, err))
        if want is not None and out.prdata != want:
            raise ScenarioError('read %02x at %d: model %08x, scenario wants %08x'
                                % (addr, access, out.prdata, want))
        self.reads.append((access, addr, out.prdata, out.pslverr))
        self.last_access = access
        return out.prdata

    def save(self, addr, slot):
        access = self.now + 1
        out = self._access(0, addr, 0, 0)
        self.stim.append((access, 'apbsave %02x %d' % (addr, slot)))
        self.slots[slot] = (out.prdata, out.prdata_x)
        self.last_access = access
        return out.prdata, out.prdata_x

    def differ(self, addr, slot):
        access = self.now + 1
        if slot not in self.slots:
            raise ScenarioError('slot %d is empty' % slot)
        self._access(0, addr, 0, 0)
        self.stim.append((access, 'apbdiffer %02x %d' % (addr, slot)))
        self.last_access = access

    def status(self, **want):
        """Read STATUS, require the model's value, and check the named
        fields the scenario expects (busy=1, cause=3, ...)."""
        value = self.read(bk.R_STATUS)
        fields = dict(busy=bk.ST_BUSY, done=bk.ST_DONE, pass_=bk.ST_PASS, fail=bk.ST_FAIL,
                      aborted=bk.ST_ABORTED, refused=bk.ST_REFUSED, mode=bk.ST_MODE,
                      por_run=bk.ST_POR_RUN, start_ignored=bk.ST_START_IGNORED,
                      write_locked=bk.ST_WRITE_LOCKED, collision=bk.ST_COLLISION,
                      overrun=bk.ST_OVERRUN)
        for name, bit in want.items():
            if name == 'cause':
                got = (value >> bk.ST_CAUSE_LSB) & 0xF
            else:
                got = (value >> fields[name]) & 1
            if got != bit:
                raise ScenarioError('STATUS %08x at %d: %s is %d, scenario wants %d'
                                    % (value, self.last_access, name, got, bit))
        return value

    # ------------------------------------------------------------------
    # Settings and runs
    # ------------------------------------------------------------------
    def write_settings(self, seed=None, n=None, l=None, d=None, i=None, s=None, p=None,
                       golden=None, mask=None):
        """Write the named settings; unnamed fields of a register keep the
        model's current values."""
        st = self.block.settings if self.block is not None else Settings.reset(self.row)
        if seed is not None:
            self.write(bk.R_SEED, seed)
        if n is not None:
            self.write(bk.R_PATTERNS, n)
        if l is not None or d is not None or i is not None:
            st = self.block.settings
            self.write(bk.R_SHIFT, (st.l if l is None else l) | (st.d if d is None else d) << 16
                       | (st.i if i is None else i) << 24)
        if s is not None or p is not None:
            st = self.block.settings
            self.write(bk.R_CAPTURE, (st.s if s is None else s) | (st.p if p is None else p) << 8)
        if golden is not None:
            self.write(bk.R_GOLDEN, golden)
        if mask is not None:
            for word in range(bk.mask_words(self.row.ch)):
                self.write(bk.R_MASK0 + 4 * word, (mask >> (32 * word)) & 0xFFFFFFFF)

    def settings(self):
        self._ensure_block()
        return self.block.settings.copy()

    def start(self, mode=bk.MODE_SELFTEST, extra=0):
        """CTRL write with START; returns its access edge."""
        data = bk.CTRL_START | (bk.CTRL_MODE if mode else 0) | extra
        self.write(bk.R_CTRL, data)
        return self.last_access

    def current_run(self):
        return self.block.run

    def last_run(self):
        return self.block.runs[-1] if self.block.runs else None

    def wait_done(self, limit=2000000):
        """Drive cycles until the done pin is seen; returns the done edge."""
        for _ in range(limit):
            out = self.tick()
            if out.done:
                return self.now - 2
        raise ScenarioError('no done within %d cycles' % limit)

    def run_selftest(self, golden=None, check_length=True, **settings):
        """Write settings, START a self-test run and wait for done. Returns
        (a, done edge, run). With check_length the done edge must follow the
        run-length formula."""
        if settings or golden is not None:
            self.write_settings(golden=golden, **settings)
        st = self.settings()
        a = self.start()
        done = self.wait_done()
        run = self.last_run()
        if check_length:
            want = a + bk.run_length(st.n, st.l, st.d, st.s, st.p)
            if done != want:
                raise ScenarioError('run from %d done at %d, run-length formula gives %d'
                                    % (a, done, want))
            if run is None or run.a != a or run.done != done:
                raise ScenarioError('run from %d was not the model\'s run' % a)
        return a, done, run

    # ------------------------------------------------------------------
    # Compression
    # ------------------------------------------------------------------
    def drive_loads(self, a, loads, gaps=None):
        """Drive the channel words of a compression run that started at edge a.

        ``loads`` holds N + 1 lists of I + L words (E bits each). Each load's
        first word is driven in the earliest cycle whose word the open window
        accepts (cycle a + 2S for load 1, 4S + P - 1 cycles after the previous
        load's last shift word). ``gaps(load, index)``, when given, returns the
        idle cycles put before word index of a load. Returns with the last
        word driven and the channel inputs idle again.
        """
        if self.block.start_edge != a or self.block.start_mode != bk.MODE_COMPRESS:
            raise ScenarioError('no compression run from edge %d' % a)
        s, p = self.block.settings.s, self.block.settings.p
        next_cycle = a + 2 * s
        for index, words in enumerate(loads):
            for position, word in enumerate(words):
                wait = gaps(index, position) if gaps is not None else 0
                first = max(self.now, next_cycle) + wait
                while self.now < first:
                    self.set_channel(0, 0)
                    self.tick()
                self.set_channel(1, word)
                self.tick()
            last_word_cycle = self.now - 1
            next_cycle = last_word_cycle + 4 * s + p - 1
        self.set_channel(0, 0)

    def compression_run(self, loads, gaps=None, settings=None):
        """Run compression mode on the given channel words and wait for done.

        ``loads`` is a list of N + 1 lists, each with I + L channel words of
        E bits, load 1 first; ``settings`` (a dict of write_settings names) is
        written first. ``gaps`` is as in drive_loads. Returns (a, done edge,
        run); the compactor outputs of the run are the entries of
        ``self.ch_out_log`` after edge a, each (cycle, value, unknown bits),
        and ``run.dropped`` lists the decision edges of dropped words. The
        expect file carries ch_out and ch_out_valid of every cycle.
        """
        if settings:
            self.write_settings(**settings)
        st = self.settings()
        if len(loads) != st.n + 1:
            raise ScenarioError('%d loads for N = %d' % (len(loads), st.n))
        for words in loads:
            if len(words) != st.i + st.l:
                raise ScenarioError('a load of %d words, I + L is %d'
                                    % (len(words), st.i + st.l))
        a = self.start(mode=bk.MODE_COMPRESS)
        self.tick()
        self.drive_loads(a, loads, gaps)
        done = self.wait_done()
        return a, done, self.last_run()

    # ------------------------------------------------------------------
    # Case files
    # ------------------------------------------------------------------
    def finish(self, tail=TAIL_CYCLES):
        self.idle(tail)
        self.end_cycle = self.now - 1
        self.stim.append((self.end_cycle, 'end'))

    def note(self, text):
        self.notes.append(text)

    def emit(self, out_dir):
        if not self.stim or self.stim[-1][1] != 'end':
            raise ScenarioError('scenario has no end')
        os.makedirs(out_dir, exist_ok=True)
        self.core.write(os.path.join(out_dir, 'core.txt'))
        lines = sorted(self.stim, key=lambda item: item[0])
        with open(os.path.join(out_dir, 'stim.txt'), 'w') as handle:
            for cycle, text in lines:
                handle.write('%d %s\n' % (cycle, text))
        k_digits = hex_digits(self.row.k)
        ch_digits = hex_digits(self.row.ch)
        with open(os.path.join(out_dir, 'expect.txt'), 'w') as handle:
            for cycle, pins in self.expect:
                if cycle > self.end_cycle:
                    break
                bits = ' '.join(str(v) for v in pins[:7])
                handle.write('%d %s %0*x %0*x %0*x\n'
                             % (cycle, bits, k_digits, pins[7], k_digits, pins[8], ch_digits,
                                pins[9]))


__all__ = ['Scenario', 'ScenarioError', 'ModelError']
