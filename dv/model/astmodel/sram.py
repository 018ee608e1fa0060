# ============================================================================
# sram.py : behavioural SRAM with cell and coupling faults
# ============================================================================
from dataclasses import dataclass

import numpy as np

from .config import DATA_BITS


@dataclass(frozen=True)
class Fault:
    kind: str            # saf, tf, cfin, cfid, cfst
    address: int
    bit: int
    value: int = 0       # saf value, tf/cfin/cfid rise 1 fall 0, cfst aggressor value
    victim_address: int = 0
    victim_bit: int = 0
    victim_value: int = 0


class Sram:
    def __init__(self, words, width, faults=()):
        self.words = words
        self.width = width
        self.cells = np.zeros((words, DATA_BITS), dtype=np.uint8)
        self.faults = list(faults)
        for fault in self.faults:
            for address in (fault.address, fault.victim_address):
                if not 0 <= address < words:
                    raise ValueError(f"fault address {address:x} outside {words} words")
        self._apply_static()

    def _of_kind(self, kind):
        return [fault for fault in self.faults if fault.kind == kind]

    def _apply_static(self):
        for fault in self._of_kind("cfst"):
            if self.cells[fault.address, fault.bit] == fault.value:
                self.cells[fault.victim_address, fault.victim_bit] = fault.victim_value
        for fault in self._of_kind("saf"):
            self.cells[fault.address, fault.bit] = fault.value

    def write(self, address, data, enable):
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

    def read(self, address):
        word = self.cells[address].copy()
        word[self.width:] = 0
        return word
