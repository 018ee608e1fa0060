# ============================================================================
# sram.py : behavioural SRAM with cell and coupling faults
# ============================================================================
from dataclasses import dataclass

import numpy as np

from .config import DATA_BITS
from .data import int_to_bits


@dataclass(frozen=True)
class Fault:
    kind: str            # saf, tf, cfin, cfid, cfst, ret, adof, npsf, wm
    address: int
    bit: int             # data bit, or the address bit of adof
    value: int = 0       # saf value, tf/cfin/cfid rise 1 fall 0, cfst aggressor value,
                         # ret decaying value, npsf forced value, wm stuck enable
    victim_address: int = 0
    victim_bit: int = 0
    victim_value: int = 0
    cycles: int = 0      # ret
    pattern: int = 0     # npsf neighbours, N E S W from bit 3 down


class UndecidedTiming(ValueError):
    """A retention decision depends on the idle time between two passes."""


NEIGHBOURS = ("north", "east", "south", "west")


class Sram:
    def __init__(self, words, width, faults=(), cmux=1):
        self.words = words
        self.width = width
        self.cmux = cmux
        self.cells = np.zeros((words, DATA_BITS), dtype=np.uint8)
        self.faults = list(faults)
        for fault in self.faults:
            for address in (fault.address, fault.victim_address):
                if not 0 <= address < words:
                    raise ValueError(f"fault address {address:x} outside {words} words")
            if fault.kind == "adof" and not 0 <= fault.bit < 16:
                raise ValueError(f"decoder-open address bit {fault.bit} out of range")
            if fault.kind in ("ret", "npsf", "wm") and not 0 <= fault.bit < width:
                raise ValueError(f"{fault.kind} fault bit {fault.bit} outside {width} bits")
        self.enable_stuck = {fault.bit: fault.value for fault in self._of_kind("wm")}
        self.previous_address = None
        self.last_write = {}
        self.pass_number = 0
        self.pass_last_cycle = {}
        self._apply_static()

    def load(self, address, value):
        """Content before the run, with the static faults applied again."""
        if not 0 <= address < self.words:
            raise ValueError(f"word address {address:x} outside {self.words} words")
        self.cells[address] = int_to_bits(value & ((1 << self.width) - 1))
        self._apply_static()

    # ------------------------------------------------------------------------
    # Time and address decoding
    # ------------------------------------------------------------------------
    def pass_start(self):
        """Ops of a new pass count their cycles from its own grant edge."""
        self.pass_number += 1

    def _decode(self, address):
        # decoder open: the word line of the previous access stays selected
        previous = self.previous_address
        self.previous_address = address
        if previous is None:
            return address
        for fault in self._of_kind("adof"):
            if fault.address == address and previous == address ^ (1 << fault.bit):
                return previous
        return address

    def _note_cycle(self, cycle):
        if cycle is not None:
            self.pass_last_cycle[self.pass_number] = cycle

    def _elapsed_reaches(self, fault, cycle):
        if cycle is None:
            raise UndecidedTiming("a retention fault needs the cycle of every access")
        written_pass, written_cycle = self.last_write[fault]
        if written_pass == self.pass_number:
            return cycle - written_cycle >= fault.cycles
        # The idle time between passes is unknown, so only its lower bound of
        # zero is used, and an outcome that depends on it is refused.
        lower = self.pass_last_cycle[written_pass] - written_cycle + cycle
        if lower >= fault.cycles:
            return True
        raise UndecidedTiming(
            f"retention of {fault.address:x}.{fault.bit} spans a pass boundary "
            f"with {lower} of {fault.cycles} cycles known"
        )

    def _neighbour(self, address, bit, side):
        column_bits = self.cmux.bit_length() - 1
        row = address >> column_bits
        physical = bit * self.cmux + (address & (self.cmux - 1))
        if side in ("north", "south"):
            row += -1 if side == "north" else 1
        else:
            physical += 1 if side == "east" else -1
        if not 0 <= row < self.words // self.cmux or not 0 <= physical < self.width * self.cmux:
            return 0
        neighbour_bit, column = divmod(physical, self.cmux)
        return int(self.cells[(row << column_bits) | column, neighbour_bit])

    def _of_kind(self, kind):
        return [fault for fault in self.faults if fault.kind == kind]

    def _apply_static(self):
        for fault in self._of_kind("cfst"):
            if self.cells[fault.address, fault.bit] == fault.value:
                self.cells[fault.victim_address, fault.victim_bit] = fault.victim_value
        for fault in self._of_kind("npsf"):
            held = 0
            for side in NEIGHBOURS:
                held = held << 1 | self._neighbour(fault.address, fault.bit, side)
            if held == fault.pattern:
                self.cells[fault.address, fault.bit] = fault.value
        for fault in self._of_kind("saf"):
            self.cells[fault.address, fault.bit] = fault.value

    def write(self, address, data, enable, cycle=None):
        self._note_cycle(cycle)
        address = self._decode(address)
        enable = enable.copy()
        for bit, value in self.enable_stuck.items():
            enable[bit] = value
        for fault in self._of_kind("ret"):
            if fault.address == address and enable[fault.bit]:
                self.last_write[fault] = (self.pass_number, cycle)

        old = self.cells[address].copy()
        new = np.where(enable == 1, data, old).astype(np.uint8)
        new[self.width:] = 0

        # blocked transitions
        for fault in self._of_kind("tf"):
            if fault.address != address or not enable[fault.bit]:
                continue
            wanted_rise = old[fault.bit] == 0 and new[fault.bit] == 1
            wanted_fall = old[fault.bit] == 1 and new[fault.bit] == 0
            if (fault.value == 1 and wanted_rise) or (fault.value == 0 and wanted_fall):
                new[fault.bit] = old[fault.bit]
        self.cells[address] = new

        # transition couplings, aggressor change taken from this write only
        for fault in self.faults:
            if fault.kind not in ("cfin", "cfid") or fault.address != address:
                continue
            before, after = old[fault.bit], new[fault.bit]
            made = (fault.value == 1 and before == 0 and after == 1) or (
                fault.value == 0 and before == 1 and after == 0
            )
            if not made:
                continue
            if fault.kind == "cfin":
                self.cells[fault.victim_address, fault.victim_bit] ^= 1
            else:
                self.cells[fault.victim_address, fault.victim_bit] = fault.victim_value

        self._apply_static()

    def read(self, address, cycle=None):
        self._note_cycle(cycle)
        address = self._decode(address)
        decayed = False
        for fault in self._of_kind("ret"):
            if fault.address != address or fault not in self.last_write:
                continue
            if self.cells[address, fault.bit] == fault.value and self._elapsed_reaches(fault, cycle):
                self.cells[address, fault.bit] ^= 1
                decayed = True
        if decayed:
            self._apply_static()

        word = self.cells[address].copy()
        word[self.width:] = 0
        return word
