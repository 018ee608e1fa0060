# ============================================================================
# scenario.py : stimulus builder and case writer for the top-level testbench
# ============================================================================
import copy
import os

from . import block as bk
from . import tables
from .block import Block, Inputs, ModelError
from .engine import Engine, EngineSetup, Program, System, SystemSetup

# cycles after the last stimulus that the case still compares
TAIL_CYCLES = 8
# queued programs an engine of the testbench holds
MAX_PROGRAMS = 512


class ScenarioError(ValueError):
    pass


STATUS_FIELDS = dict(busy=bk.ST_BUSY, field=bk.ST_FIELD, done=bk.ST_DONE, pass_=bk.ST_PASS,
                     aborted=bk.ST_ABORTED, refused=bk.ST_REFUSED, no_grant=bk.ST_NO_GRANT,
                     released=bk.ST_RELEASED, locked=bk.ST_LOCKED, end=bk.ST_END,
                     missed=bk.ST_MISSED, start_ignored=bk.ST_START_IGNORED,
                     write_locked=bk.ST_WRITE_LOCKED, key_error=bk.ST_KEY_ERROR,
                     ack_drop=bk.ST_ACK_DROP, fault_crit=bk.ST_FAULT_CRIT,
                     fault_noncrit=bk.ST_FAULT_NONCRIT)


class Scenario:
    """Drives the block model, the engine models and the system model, and
    records the stimulus and every output. ``self.now`` is always the next
    cycle to be driven; a scenario starts with ``reset()``."""

    def __init__(self, config, name='scenario', seed=1):
        self.config = config
        self.name = name
        self.seed = seed
        self.row = tables.row(config)
        if not self.row.limits_ok():
            raise ScenarioError('row %s is refused by the row check' % self.row.name)
        self.ne = self.row.ne
        self.block = Block(self.row)
        self.engines = [Engine(j) for j in range(self.ne)]
        self.system = System(SystemSetup())
        self.auto_ack = True
        self.now = 1
        self.inputs = Inputs()
        self.erst_n = 0
        self.stim = []
        self.expect = []
        self.last_pins = None
        self.done_trace = [0]
        self.notes = []
        self.checked = 0
        self.next_check = 0
        self.start_level = [0] * self.ne
        self.start_fall = [None] * self.ne
        self.last_access = None
        self.last_out = None
        self.end_cycle = None

    # ------------------------------------------------------------------
    # Engines and system
    # ------------------------------------------------------------------
    def setup_engine(self, j, div=1, phase=0, esync=0, **default):
        if self.now != 1:
            raise ScenarioError('engine %d set up after the first cycle' % j)
        program = Program(**default)
        program.check()
        self.engines[j].setup = EngineSetup(div=div, phase=phase, esync=esync, default=program)

    def program(self, j, kind='A', lat=1, run=20, pass_=1, late=0, width=2):
        """Queue the program of engine j's next accepted or refused start."""
        self.engines[j].add(Program(kind, lat, run, pass_, late, width))

    def programs(self, mask, **program):
        for j in range(self.ne):
            if mask >> j & 1:
                self.program(j, **program)

    def own(self, j, run, pass_=1):
        """Engine j starts a run of its own at its next clock edge."""
        self.engines[j].own(run, pass_)
        self._line('own %d %d %d' % (j, run, pass_))

    def set_system(self, **setup):
        self.system.setup = SystemSetup(**setup)

    def set_ack(self, level):
        """Drive sys_hold_ack by hand from this cycle; the system model stops."""
        self.auto_ack = False
        self._set_ack(level)

    def _set_ack(self, level):
        if level != self.inputs.ack or self.now == 1:
            self._line('ack %d' % level)
        self.inputs.ack = level

    # ------------------------------------------------------------------
    # Cycles
    # ------------------------------------------------------------------
    def _line(self, text):
        self.stim.append((self.now, text))

    def tick(self, apb=None):
        """Drive one cycle and return the model's outputs in it."""
        if self.now == 1 and self.inputs.rst_n:
            raise ScenarioError('cycle 1 must drive rst_n low')
        t = self.now
        for engine in self.engines:
            if not self.erst_n:
                engine.reset()
        done = pass_ = 0
        for j, engine in enumerate(self.engines):
            done |= engine.done << j
            pass_ |= engine.pass_ << j
        self.inputs.done = done
        self.inputs.pass_ = pass_
        self.inputs.apb = apb
        out = self.block.cycle(self.inputs)
        self.inputs.apb = None
        pins = (out.eng_start, done, pass_) + out.bits()
        if pins != self.last_pins:
            self.expect.append((t, pins))
            self.last_pins = pins
        self.done_trace.append(done)
        self._check_start_low(t, out.eng_start)
        for engine in self.engines:
            engine.edge(t, (out.eng_start >> engine.index) & 1, self.erst_n)
        ack = self.system.edge(t, out.sys_hold_req)
        self.now += 1
        self.last_out = out
        if self.auto_ack:
            self._set_ack(ack)
        schedules = self.block.schedules
        while self.next_check < len(schedules) and (schedules[self.next_check].z is not None
                                                    or schedules[self.next_check].dropped):
            if not schedules[self.next_check].dropped:
                self._check_schedule(schedules[self.next_check])
            self.next_check += 1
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

    def until(self, condition, limit=400000, what='condition'):
        for _ in range(limit):
            if condition():
                return self.now
            self.tick()
        raise ScenarioError('%s not met in %d cycles' % (what, limit))

    def peek(self, condition, limit=400000, what='condition'):
        """Run a copy of the scenario until condition(copy) holds, and return
        the copy's self.now. The scenario itself does not move, so an access
        can then be placed at an edge found ahead."""
        probe = copy.deepcopy(self)
        for _ in range(limit):
            if condition(probe):
                return probe.now
            probe.tick()
        raise ScenarioError('%s not met in %d cycles of the probe' % (what, limit))

    def wait_end(self, limit=400000):
        """Drive cycles until the current schedule has ended; returns it.
        After a reset it first waits for the power-on request."""
        if self.block.sched is None:
            self.until(lambda: self.block.sched is not None, 2000, 'a request')
        sched = self.block.sched
        self.until(lambda: sched.z is not None, limit, 'schedule end')
        return sched

    # ------------------------------------------------------------------
    # Inputs
    # ------------------------------------------------------------------
    def set_rst(self, level):
        if level != self.inputs.rst_n or self.now == 1:
            self._line('rst %d' % level)
        self.inputs.rst_n = level

    def set_erst(self, level):
        if level != self.erst_n or self.now == 1:
            self._line('erst %d' % level)
        self.erst_n = level

    def set_por(self, level):
        if level != self.inputs.por_go or self.now == 1:
            self._line('por %d' % level)
        self.inputs.por_go = level

    # ------------------------------------------------------------------
    # Reset
    # ------------------------------------------------------------------
    def reset(self, low_cycles=3, engines=True, por=None):
        """rst_n low for low_cycles, then high in cycle r, which is returned.
        The engines are reset with the block unless engines is False. Returns
        with self.now = r + 1."""
        if por is not None:
            self.set_por(por)
        elif self.now == 1:
            self.set_por(0)
        if self.now == 1:
            self._set_ack(0)
            self.set_erst(0)
        self.set_rst(0)
        if engines:
            self.set_erst(0)
        self.idle(low_cycles)
        self.set_rst(1)
        if engines:
            self.set_erst(1)
        r = self.now
        self.r = r
        self.tick()
        return r

    def power_on(self, por_cycle=None):
        """Reset with por_go high through the release (or raised at
        por_cycle) and wait for the power-on schedule's end."""
        if por_cycle is None:
            self.reset(por=1)
        else:
            self.reset(por=0)
            self.run_to(por_cycle - 1)
            self.set_por(1)
        self.until(lambda: self.block.sched is not None, 1000, 'power-on request')
        return self.wait_end()

    # ------------------------------------------------------------------
    # APB
    # ------------------------------------------------------------------
    def _access(self, write, addr, data, strb):
        self.tick()
        return self.tick(apb=(write, addr, data, strb))

    def write(self, addr, data, strb=0xF, err=None):
        """APB write; returns pslverr. Its access edge is self.now + 1."""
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
        access = self.now + 1
        out = self._access(0, addr, 0, 0)
        self.stim.append((access, 'apbr %02x %08x %d' % (addr, out.prdata, out.pslverr)))
        if err is not None and out.pslverr != err:
            raise ScenarioError('read %02x at %d: model pslverr %d, scenario wants %d'
                                % (addr, access, out.pslverr, err))
        if want is not None and out.prdata != want:
            raise ScenarioError('read %02x at %d: model %08x, scenario wants %08x'
                                % (addr, access, out.prdata, want))
        self.last_access = access
        return out.prdata

    def write_at(self, edge, addr, data, strb=0xF, err=None):
        """Write whose access edge is edge."""
        if edge < self.now + 1:
            raise ScenarioError('access edge %d already passed (now %d)' % (edge, self.now))
        self.run_to(edge - 2)
        return self.write(addr, data, strb, err)

    def read_at(self, edge, addr, want=None, err=None):
        if edge < self.now + 1:
            raise ScenarioError('access edge %d already passed (now %d)' % (edge, self.now))
        self.run_to(edge - 2)
        return self.read(addr, want, err)

    def ctrl(self, bits, key=True, err=None, at=None):
        data = bits | (bk.KEYED if key else 0)
        if at is not None:
            return self.write_at(at, bk.R_CTRL, data, err=err)
        return self.write(bk.R_CTRL, data, err=err)

    def start(self, at=None, err=0):
        """Keyed START; returns its access edge."""
        self.ctrl(bk.CTRL_START, at=at, err=err)
        return self.last_access

    def abort(self, at=None, err=0):
        self.ctrl(bk.CTRL_ABORT, at=at, err=err)
        return self.last_access

    def clear(self, at=None):
        self.ctrl(bk.CTRL_CLEAR, at=at, err=0)
        return self.last_access

    def status(self, **want):
        """Read STATUS and require the named fields (busy=1, cause=3, step=2)."""
        value = self.read(bk.R_STATUS)
        for name, bit in want.items():
            if name == 'cause':
                got = (value >> bk.ST_CAUSE_LSB) & 7
            elif name == 'step':
                got = (value >> bk.ST_STEP_LSB) & 15
            else:
                got = (value >> STATUS_FIELDS[name]) & 1
            if got != bit:
                raise ScenarioError('STATUS %08x at %d: %s is %d, scenario wants %d'
                                    % (value, self.last_access, name, got, bit))
        return value

    def read_all(self):
        """Read every register of the map, the step entries included."""
        for addr in (bk.R_CTRL, bk.R_STATUS, bk.R_SCHED, bk.R_PERIOD, bk.R_HOLD_WAIT,
                     bk.R_RESULTS, bk.R_HUNG, bk.R_COUNTS, bk.R_OUTCOME_LO, bk.R_OUTCOME_HI,
                     bk.R_CONFIG):
            self.read(addr)
        for step in range(tables.STEPS):
            self.read(bk.R_STEP0 + 4 * step)

    def read_results(self):
        for addr in (bk.R_STATUS, bk.R_RESULTS, bk.R_HUNG, bk.R_OUTCOME_LO, bk.R_OUTCOME_HI,
                     bk.R_COUNTS):
            self.read(addr)

    def write_step(self, step, engines, timeout, crit=0, sof=0, err=0):
        word = (engines & 0xFFFF) | (timeout & 0xFFF) << 16 | crit << 28 | sof << 29
        return self.write(bk.R_STEP0 + 4 * step, word, err=err)

    def write_sched(self, err=0, **fields):
        b = self.block
        values = dict(first=b.field_first, last=b.field_last, shift=b.shift,
                      periodic=b.periodic, end_ie=b.end_ie, missed_ie=b.missed_ie)
        for name, value in fields.items():
            if name not in values:
                raise ScenarioError('SCHED has no field %s' % name)
            values[name] = value
        word = (values['first'] | values['last'] << 4 | values['shift'] << 16
                | values['periodic'] << 24 | values['end_ie'] << 28 | values['missed_ie'] << 29)
        return self.write(bk.R_SCHED, word, err=err)

    # ------------------------------------------------------------------
    # Start low time
    # ------------------------------------------------------------------
    def _check_start_low(self, t, start):
        """Every start stays low at least G cycles between two runs."""
        for j in range(self.ne):
            level = (start >> j) & 1
            if level and not self.start_level[j]:
                fall = self.start_fall[j]
                if fall is not None and t - fall < self.row.g:
                    raise ModelError('eng_start[%d] low for %d cycles before cycle %d'
                                     % (j, t - fall, t))
            if not level and self.start_level[j]:
                self.start_fall[j] = t
            self.start_level[j] = level
        if not self.inputs.rst_n:
            self.start_fall = [None] * self.ne

    # ------------------------------------------------------------------
    # Schedule-length check
    # ------------------------------------------------------------------
    def _done_pin(self, j, cycle):
        if cycle < 1 or cycle >= len(self.done_trace):
            return 0
        return (self.done_trace[cycle] >> j) & 1

    def step_time(self, step):
        """D_k of a step from the outcome kinds and the done pins."""
        codes = dict((j, item[0]) for j, item in step.outcomes.items())
        if any(code == bk.OUT_TIMEOUT for code in codes.values()):
            return step.t
        times = []
        for j, code in codes.items():
            if code in (bk.OUT_HUNG, bk.OUT_BUSY):
                times.append(0)
            elif code == bk.OUT_REFUSED:
                times.append(self.row.accept)
            else:
                c = step.s if self._done_pin(j, step.s - 2) == 0 else step.s + self.row.accept
                u = c - 1
                while not self._done_pin(j, u):
                    u += 1
                    if u > step.s + step.t:
                        raise ModelError('engine %d: no done rise after %d' % (j, c))
                times.append(u - step.s + 3)
        return max(times)

    def _check_schedule(self, sched):
        g = self.row.g
        if sched.refused or sched.go is None:
            return
        total = 0
        previous_o = None
        for step in sched.steps:
            want_s = sched.go + g if previous_o is None else previous_o + g
            if step.s != want_s:
                raise ModelError('step %d starts at %d, the step timing gives %d'
                                 % (step.index, step.s, want_s))
            d = self.step_time(step)
            o = max(item[1] for item in step.outcomes.values())
            if o != step.s + d:
                raise ModelError('step %d from %d decided at %d, D_k gives %d'
                                 % (step.index, step.s, o, step.s + d))
            if step.end is not None and step.end != o + 1:
                raise ModelError('step %d ends at %d, not o_k + 1 = %d'
                                 % (step.index, step.end, o + 1))
            total += g + d
            previous_o = o
        ran_all = len(sched.steps) == sched.last - sched.first + 1 and \
            all(step.end is not None for step in sched.steps)
        if ran_all and sched.steps and sched.z == sched.steps[-1].end:
            want = sched.go + total + 1
            if sched.z != want:
                raise ModelError('schedule from %d ends at %d, the formula gives %d'
                                 % (sched.go, sched.z, want))
            self.notes.append('%s schedule: go %d, z %d = go + %d + 1'
                              % (sched.kind, sched.go, sched.z, total))
            self.checked += 1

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
        if self.end_cycle is None:
            raise ScenarioError('scenario has no end')
        for engine in self.engines:
            if len(engine.programs) > MAX_PROGRAMS:
                raise ScenarioError('engine %d has %d programs, the testbench holds %d'
                                    % (engine.index, len(engine.programs), MAX_PROGRAMS))
        os.makedirs(out_dir, exist_ok=True)
        lines = sorted(self.stim, key=lambda item: item[0])
        with open(os.path.join(out_dir, 'stim.txt'), 'w') as handle:
            for cycle, text in lines:
                handle.write('%d %s\n' % (cycle, text))
        with open(os.path.join(out_dir, 'engines.txt'), 'w') as handle:
            for engine in self.engines:
                setup = engine.setup
                handle.write('setup %d %d %d %d %s\n' % (engine.index, setup.div, setup.phase,
                                                        setup.esync, setup.default.line(0)[2:]))
                for number in sorted(engine.programs):
                    handle.write('prog %d %s\n' % (engine.index,
                                                    engine.programs[number].line(number)))
        with open(os.path.join(out_dir, 'expect.txt'), 'w') as handle:
            for cycle, pins in self.expect:
                if cycle > self.end_cycle:
                    break
                handle.write('%d %04x %04x %04x %s\n'
                             % (cycle, pins[0], pins[1], pins[2],
                                ' '.join(str(v) for v in pins[3:])))


__all__ = ['Scenario', 'ScenarioError', 'ModelError']
