# ============================================================================
# inject.py : random faults of every class for one port
# ============================================================================
import numpy as np

from .sram import Fault

CLASSES = ("saf", "tf", "cfin", "cfid", "cfst", "ret", "adof", "npsf", "wm")


class FaultPicker:
    def __init__(self, port, seed):
        self.port = port
        self.words = port.words
        self.width = port.width
        self.address_bits = max(1, (port.words - 1).bit_length())
        self.rng = np.random.default_rng(seed)

    def _int(self, high):
        return int(self.rng.integers(high))

    def cell(self):
        return self._int(self.words), self._int(self.width)

    def two_cells(self):
        while True:
            aggressor, victim = self.cell(), self.cell()
            if aggressor != victim:
                return aggressor, victim

    def partner_pair(self):
        """Address and address bit whose partner exists in the port."""
        while True:
            address, bit = self._int(self.words), self._int(self.address_bits)
            if address ^ (1 << bit) < self.words:
                return address, bit

    def make(self, kind, retention_cycles=1):
        if kind == "saf":
            address, bit = self.cell()
            return Fault("saf", address, bit, self._int(2))
        if kind == "tf":
            address, bit = self.cell()
            return Fault("tf", address, bit, self._int(2))
        if kind in ("cfin", "cfid", "cfst"):
            (address, bit), (victim_address, victim_bit) = self.two_cells()
            victim_value = 0 if kind == "cfin" else self._int(2)
            return Fault(kind, address, bit, self._int(2), victim_address, victim_bit, victim_value)
        if kind == "ret":
            address, bit = self.cell()
            return Fault("ret", address, bit, self._int(2), cycles=retention_cycles)
        if kind == "adof":
            address, bit = self.partner_pair()
            return Fault("adof", address, bit)
        if kind == "npsf":
            address, bit = self.cell()
            return Fault("npsf", address, bit, self._int(2), pattern=self._int(16))
        if kind == "wm":
            return Fault("wm", 0, self._int(self.width), self._int(2))
        raise ValueError(f"unknown fault class {kind!r}")
