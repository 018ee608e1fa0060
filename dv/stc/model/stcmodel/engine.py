# ============================================================================
# engine.py : behavioural engine and system models of the testbench
# ============================================================================
from dataclasses import dataclass, field

# ----------------------------------------------------------------------------
# Engine programs
# ----------------------------------------------------------------------------
# One program is taken at every start rise that finds the engine idle. A
# queued program names the number of that rise since time 0, and every other
# rise takes the engine's default program.
# Counts are in edges of the engine's own clock: lat from the edge that sees
# the rise to the done fall, run from the done fall to the done rise, width
# of the low pulse of a refusal. With late set, pass shows the opposite value
# in the first engine cycle after the done rise.
ACCEPT = 'A'
REFUSE = 'R'
PULSE = 'P'

IDLE = 0
LAT = 1
RUN = 2
LATE = 3
LAT_PULSE = 4
LOW_PULSE = 5


class EngineError(ValueError):
    pass


@dataclass
class Program:
    kind: str = ACCEPT
    lat: int = 1
    run: int = 20
    pass_: int = 1
    late: int = 0
    width: int = 2

    def line(self, index):
        return '%d %s %d %d %d %d %d' % (index, self.kind, self.lat, self.run, self.pass_,
                                         self.late, self.width)

    def check(self):
        if self.kind not in (ACCEPT, REFUSE, PULSE):
            raise EngineError('program kind %s' % self.kind)
        if self.lat < 0 or self.run < 1 or self.width < 1 or self.lat > 1 << 20 \
                or self.run > 1 << 24 or self.width > 1 << 20:
            raise EngineError('program %s out of range' % self)


@dataclass
class EngineSetup:
    div: int = 1
    phase: int = 0
    esync: int = 0
    default: Program = field(default_factory=Program)


class Engine:
    """Behavioural engine. A clock edge of the engine is every div-th edge of
    clk, at edges t with t % div == phase. Its flops are reset by its own
    reset pin, asynchronously."""

    def __init__(self, index, setup=None):
        self.index = index
        self.setup = setup or EngineSetup()
        self.programs = {}
        self.next_slot = 0
        self.taken = 0
        self.own_toggle = 0
        self.own_run = 0
        self.own_pass = 0
        self.runs = []
        self.reset()

    def reset(self):
        self.done = 0
        self.pass_ = 0
        self.state = IDLE
        self.count = 0
        self.chain = [0, 0]
        self.start_prev = 0
        self.own_seen = self.own_toggle
        self.program = None
        self.in_own = 0

    def add(self, program):
        """Queue a program for the next start rise that has none yet."""
        program.check()
        number = max(self.taken, self.next_slot)
        self.programs[number] = program
        self.next_slot = number + 1
        return number

    def own(self, run, pass_):
        """A run that the test starts itself, taken at the engine's next
        edge if it is idle then."""
        self.own_toggle ^= 1
        self.own_run = run
        self.own_pass = pass_

    def pins(self):
        return self.done, self.pass_

    def _next_program(self):
        program = self.programs.get(self.taken, self.setup.default)
        self.taken += 1
        return program

    def edge(self, t, start_pin, rst_n):
        """Clock edge t of clk, with the start pin and the engine's reset in
        cycle t."""
        if not rst_n:
            self.reset()
            return
        setup = self.setup
        if setup.div > 1 and t % setup.div != setup.phase:
            return
        if setup.esync == 0:
            start = start_pin
        else:
            start = self.chain[setup.esync - 1]
        self.chain = [start_pin, self.chain[0]]
        rise = start and not self.start_prev
        self.start_prev = start
        own_request = self.own_toggle != self.own_seen
        self.own_seen = self.own_toggle

        if self.state == IDLE:
            if own_request:
                self.done = 0
                self.pass_ = 0
                self.count = self.own_run
                self.program = Program(ACCEPT, 0, self.own_run, self.own_pass, 0, 1)
                self.in_own = 1
                self.state = RUN
                self.runs.append(('own', t))
            elif rise:
                program = self._next_program()
                self.program = program
                self.in_own = 0
                self.runs.append((program.kind, t))
                if program.kind == ACCEPT:
                    if program.lat == 0:
                        self.done = 0
                        self.pass_ = 0
                        self.count = program.run
                        self.state = RUN
                    else:
                        self.count = program.lat
                        self.state = LAT
                elif program.kind == PULSE:
                    if program.lat == 0:
                        self.done = 0
                        self.count = program.width
                        self.state = LOW_PULSE
                    else:
                        self.count = program.lat
                        self.state = LAT_PULSE
        elif self.state == LAT:
            self.count -= 1
            if self.count == 0:
                self.done = 0
                self.pass_ = 0
                self.count = self.program.run
                self.state = RUN
        elif self.state == RUN:
            self.count -= 1
            if self.count == 0:
                self.done = 1
                if self.program.late:
                    self.pass_ = 1 - self.program.pass_
                    self.state = LATE
                else:
                    self.pass_ = self.program.pass_
                    self.state = IDLE
        elif self.state == LATE:
            self.pass_ = self.program.pass_
            self.state = IDLE
        elif self.state == LAT_PULSE:
            self.count -= 1
            if self.count == 0:
                self.done = 0
                self.count = self.program.width
                self.state = LOW_PULSE
        elif self.state == LOW_PULSE:
            self.count -= 1
            if self.count == 0:
                self.done = 1
                self.state = IDLE


# ----------------------------------------------------------------------------
# Functional system
# ----------------------------------------------------------------------------
@dataclass
class SystemSetup:
    """Hold response of the functional system. grant: cycles from a request
    rise (as the system sees it, at the pin) to the ack rise, None for never.
    release: cycles from the request fall to the ack fall. drop_after:
    cycles from the grant to an early ack fall, None for never."""
    grant: int = 2
    release: int = 2
    drop_after: int = None


class System:
    def __init__(self, setup=None):
        self.setup = setup or SystemSetup()
        self.ack = 0
        self.req_prev = 0
        self.rise_at = None
        self.fall_at = None
        self.drop_at = None
        self.dropped = 0

    def edge(self, t, req):
        """Clock edge t with sys_hold_req in cycle t. Returns the ack level
        to drive from cycle t + 1."""
        setup = self.setup
        if req and not self.req_prev:
            self.fall_at = None
            self.dropped = 0
            if setup.grant is not None:
                self.rise_at = t + setup.grant
        if not req and self.req_prev:
            self.rise_at = None
            self.drop_at = None
            self.fall_at = t + setup.release
        self.req_prev = req
        if self.rise_at is not None and t >= self.rise_at:
            self.rise_at = None
            if not self.dropped:
                self.ack = 1
                if setup.drop_after is not None:
                    self.drop_at = t + setup.drop_after
        if self.drop_at is not None and t >= self.drop_at:
            self.drop_at = None
            self.dropped = 1
            self.ack = 0
        if self.fall_at is not None and t >= self.fall_at:
            self.fall_at = None
            self.ack = 0
        return self.ack
