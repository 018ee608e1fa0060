# ============================================================================
# run.py : whole run over groups and the case file interface
# ============================================================================
from dataclasses import dataclass, field
from pathlib import Path

from .capture import FailFifo, Record, stops_issue
from .config import FIFO_DEPTH, cluster as load_cluster
from .data import bits_to_int, op_data
from .program import (
    ERR_NONE,
    MODE_NORMAL,
    MODE_STOP,
    Registers,
    check_start,
    expand,
)
from .rom import ROM
from .sram import Fault, Sram
from .counters import Counters
from .transparent import run_transparent, transparent_lines

GRANT_ALWAYS = "always"
GRANT_NEVER = "never"


# ----------------------------------------------------------------------------
# Case description
# ----------------------------------------------------------------------------
@dataclass
class Case:
    cluster: int = 0
    registers: list = field(default_factory=list)      # (offset, value)
    faults: dict = field(default_factory=dict)         # port -> [Fault]
    grants: dict = field(default_factory=dict)         # port -> always, never or int
    start: int = 1
    comments: list = field(default_factory=list)
    checks: list = field(default_factory=list)     # extra result lines: counters
    words: dict = field(default_factory=dict)          # port -> {address: content before the run}

    def add_fault(self, port, fault):
        self.faults.setdefault(port, []).append(fault)

    def add_word(self, port, address, value):
        self.words.setdefault(port, {})[address] = value

    def text(self):
        lines = [f"# {comment}" for comment in self.comments]
        lines.append(f"cluster {self.cluster}")
        for offset, value in self.registers:
            lines.append(f"reg {offset:03x} {value:08x}")
        for port in sorted(self.faults):
            for fault in self.faults[port]:
                lines.append(f"fault {port:x} {fault_text(fault)}")
        for port in sorted(self.words):
            for address, value in sorted(self.words[port].items()):
                lines.append(f"word {port:x} {address:x} {value:x}")
        for port in sorted(self.grants):
            grant = self.grants[port]
            lines.append(f"grant {port:x} {grant if isinstance(grant, str) else int(grant)}")
        for check in self.checks:
            lines.append(f"check {check}")
        lines.append(f"start {self.start:x}")
        return "\n".join(lines) + "\n"


def _edge(value):
    return "rise" if value else "fall"


def fault_text(fault):
    if fault.kind == "saf":
        return f"saf {fault.address:x} {fault.bit:x} {fault.value}"
    if fault.kind == "tf":
        return f"tf {fault.address:x} {fault.bit:x} {_edge(fault.value)}"
    if fault.kind == "cfin":
        return (
            f"cfin {fault.address:x} {fault.bit:x} {_edge(fault.value)} "
            f"{fault.victim_address:x} {fault.victim_bit:x}"
        )
    if fault.kind == "cfid":
        return (
            f"cfid {fault.address:x} {fault.bit:x} {_edge(fault.value)} "
            f"{fault.victim_address:x} {fault.victim_bit:x} {fault.victim_value}"
        )
    if fault.kind == "ret":
        return f"ret {fault.address:x} {fault.bit:x} {fault.value} {fault.cycles}"
    if fault.kind == "adof":
        return f"adof {fault.address:x} {fault.bit:x}"
    if fault.kind == "npsf":
        return f"npsf {fault.address:x} {fault.bit:x} {fault.pattern:x} {fault.value}"
    if fault.kind == "wm":
        return f"wm {fault.bit:x} {fault.value}"
    return (
        f"cfst {fault.address:x} {fault.bit:x} {fault.value} "
        f"{fault.victim_address:x} {fault.victim_bit:x} {fault.victim_value}"
    )


def _parse_fault(words):
    kind = words[0]
    if kind == "saf":
        return Fault("saf", int(words[1], 16), int(words[2], 16), int(words[3], 16))
    if kind == "tf":
        return Fault("tf", int(words[1], 16), int(words[2], 16), 1 if words[3] == "rise" else 0)
    if kind == "cfin":
        return Fault("cfin", int(words[1], 16), int(words[2], 16), 1 if words[3] == "rise" else 0,
                     int(words[4], 16), int(words[5], 16))
    if kind == "cfid":
        return Fault("cfid", int(words[1], 16), int(words[2], 16), 1 if words[3] == "rise" else 0,
                     int(words[4], 16), int(words[5], 16), int(words[6], 16))
    if kind == "cfst":
        return Fault("cfst", int(words[1], 16), int(words[2], 16), int(words[3], 16),
                     int(words[4], 16), int(words[5], 16), int(words[6], 16))
    if kind == "ret" and len(words) == 5:
        return Fault("ret", int(words[1], 16), int(words[2], 16), int(words[3], 16), cycles=int(words[4], 10))
    if kind == "adof" and len(words) == 3:
        return Fault("adof", int(words[1], 16), int(words[2], 16))
    if kind == "npsf" and len(words) == 5:
        return Fault("npsf", int(words[1], 16), int(words[2], 16), int(words[4], 16), pattern=int(words[3], 16))
    if kind == "wm" and len(words) == 3:
        return Fault("wm", 0, int(words[1], 16), int(words[2], 16))
    raise ValueError(f"unknown fault kind {kind!r}")


def parse_case(text):
    case = Case()
    for number, raw in enumerate(text.splitlines(), start=1):
        line = raw.split("#", 1)[0].split()
        if not line:
            continue
        directive, arguments = line[0], line[1:]
        if directive == "cluster":
            case.cluster = int(arguments[0])
        elif directive == "reg":
            case.registers.append((int(arguments[0], 16), int(arguments[1], 16)))
        elif directive == "fault":
            case.add_fault(int(arguments[0], 16), _parse_fault(arguments[1:]))
        elif directive == "grant":
            value = arguments[1]
            case.grants[int(arguments[0], 16)] = value if value in (GRANT_ALWAYS, GRANT_NEVER) else int(value)
        elif directive == "word":
            case.add_word(int(arguments[0], 16), int(arguments[1], 16), int(arguments[2], 16))
        elif directive == "check" and arguments in (["counters"], ["content"]):
            case.checks.append(arguments[0])
        elif directive == "start":
            case.start = int(arguments[0], 16)
        else:
            raise ValueError(f"line {number}: unknown directive {directive!r}")
    return case


# ----------------------------------------------------------------------------
# Pass execution
# ----------------------------------------------------------------------------
@dataclass
class PassResult:
    stopped: bool
    issued: int
    fail_seen: bool


def run_pass(stream, group, srams, registers, fifo, mode, observer=None):
    mask_bits = registers.mask_bits
    cutoff = None
    fail_seen = False
    issued = 0
    for number in range(len(stream)):
        if cutoff is not None and stream.cycle[number] > cutoff:
            break
        segment = stream.segments[stream.element[number]]
        op = ROM[segment.rom][stream.op_index[number]]
        address = int(stream.address[number])
        data, enable = op_data(op, address, segment.bg, segment.invert, group.cmux, mask_bits, registers.seed)

        for port in group.ports:
            sram = srams[port.number]
            if not op.read:
                sram.write(address, data, enable, cycle=int(stream.cycle[number]))
                continue
            difference = sram.read(address, cycle=int(stream.cycle[number])) ^ data
            difference[port.width:] = 0
            if not difference.any():
                continue
            fail_seen = True
            record = Record(
                port=port.number,
                address=address,
                bits=bits_to_int(difference),
                entry=segment.entry,
                op_index=int(stream.op_index[number]),
                loop0=segment.loop0,
                loop1=segment.loop1,
                op_number=number,
            )
            outcome = fifo.offer(record, mode)
            if observer is not None:
                observer(record, outcome, mode, (group.number, int(stream.element[number])), group.column_bits)
            # The record's stage F edge is its op's stage I edge plus Lg + 4.
            if cutoff is None and stops_issue(outcome, mode):
                cutoff = int(stream.cycle[number]) + group.latency + 4
        issued = number + 1
    return PassResult(stopped=cutoff is not None, issued=issued, fail_seen=fail_seen)


# ----------------------------------------------------------------------------
# Whole run
# ----------------------------------------------------------------------------
@dataclass
class RunResult:
    lines: list
    records: list
    passed: int
    untested: int
    overflow: int
    error: int
    cycles: dict
    passes: int
    # every failing read of every pass, in the order of the fail event port
    events: list = field(default_factory=list)


def make_sram(case, port):
    sram = Sram(port.words, port.width, case.faults.get(port.number, ()), cmux=port.cmux)
    for address, value in sorted(case.words.get(port.number, {}).items()):
        sram.load(address, value)
    return sram


def _grant_in_time(grant, timeout):
    if grant == GRANT_ALWAYS:
        return True
    if grant == GRANT_NEVER:
        if timeout == 0:
            raise ValueError("a master that never grants with timeout 0 never ends the run")
        return False
    # hold_req rises at h, the master first samples it at h+1 and drives
    # hold_ack at h+1+delay, so the grant edge is h+2+delay
    return timeout == 0 or grant + 2 <= timeout


def run(case, fifo_depth=FIFO_DEPTH):
    cluster = load_cluster(case.cluster)
    registers = Registers(port_count=len(cluster.ports))
    for offset, value in case.registers:
        registers.write(offset, value)
    registers.write(0x004, case.start)

    lines = []
    error = check_start(registers, cluster)
    if error != ERR_NONE:
        lines.append(f"end 0 0 0 {error}")
        return RunResult(lines, [], 0, 0, 0, error, {}, 0)

    if registers.transparent:
        return run_transparent_case(case, cluster, registers)

    srams = {port.number: make_sram(case, port) for port in cluster.ports}
    mode = registers.mode
    fifo = FailFifo(fifo_depth)
    counters = Counters(registers.io_select)
    records = []
    events = []

    def observe(record, outcome, mode, element, column_bits):
        events.append(record)
        counters.observe(record, outcome, mode, element, column_bits)

    fail_seen = False
    untested = 0
    cycles = {}
    passes = 0

    for group in cluster.groups(registers.port_enable):
        granted = all(
            _grant_in_time(case.grants.get(port.number, GRANT_ALWAYS), registers.grant_timeout)
            for port in group.ports
        )
        if not granted:
            for port in group.ports:
                untested |= 1 << port.number
            continue

        stream = expand(registers, group)
        skip = (0, 0)
        while True:
            fifo.pass_start(skip)
            for port in group.ports:
                srams[port.number].pass_start()
            counters.pass_start()
            result = run_pass(stream, group, srams, registers, fifo, mode, observe)
            passes += 1
            fail_seen |= result.fail_seen
            # A stop record stops the pass even when every op was already
            # issued, so a fail in the last ops still gives STOPPED and one
            # more pass that stores nothing. This follows the rule as worded.
            if not result.stopped:
                break
            if mode == MODE_STOP:
                skip = fifo.resume if fifo.resume is not None else (result.issued, 0)
            else:
                skip = fifo.resume
            for record in fifo.drain():
                records.append(record)
                lines.append(record.line())
            lines.append("stop")
        cycles[group.number] = len(stream) + stream.pause_cycles + group.latency + 4

    for record in fifo.drain():
        records.append(record)
        lines.append(record.line())
    passed = int(untested == 0 and not fail_seen)
    lines.append(f"end {passed} {untested:x} {int(fifo.overflow)} 0")
    if mode == MODE_NORMAL:
        for number in sorted(cycles):
            lines.append(f"cycles {number} {cycles[number]}")
    if "counters" in case.checks:
        lines += counters.lines(len(cluster.ports))
    return RunResult(lines, records, passed, untested, int(fifo.overflow), 0, cycles, passes, events)


def run_file(path):
    return run(parse_case(Path(path).read_text()))


# ----------------------------------------------------------------------------
# Transparent run
# ----------------------------------------------------------------------------
def run_transparent_case(case, cluster, registers):
    from .transparent import slice_port

    if "counters" in case.checks:
        raise ValueError("counters are not modelled for transparent runs")
    port = cluster.ports[slice_port(registers.tr_ctrl)]
    if case.grants.get(port.number, GRANT_ALWAYS) != GRANT_ALWAYS:
        raise ValueError("transparent cases are modelled with an immediate grant only")
    group_latency = max(item.latency for item in cluster.ports if item.group == port.group)
    sram = make_sram(case, port)
    result = run_transparent(registers, cluster, sram, group_latency)
    lines = transparent_lines(result, port.group)
    passed = int(not result.mismatch)
    return RunResult(lines, result.records, passed, 0, 0, 0, {port.group: result.window}, 1)

