# ============================================================================
# rom.py : march element ROM in march notation
# ============================================================================
import re
from dataclasses import dataclass

CLASS_ALL = 0
CLASS_EVEN = 1
CLASS_ODD = 2
CLASS_MASK = 3

_CLASS_LETTER = {"": CLASS_ALL, "e": CLASS_EVEN, "o": CLASS_ODD, "m": CLASS_MASK}


@dataclass(frozen=True)
class Op:
    read: bool
    cls: int
    pa: int
    pb: int

    def notation(self):
        letter = {CLASS_ALL: "", CLASS_EVEN: "e", CLASS_ODD: "o", CLASS_MASK: "m"}[self.cls]
        if not self.read:
            return f"w{letter}{self.pa}" if letter != "m" else f"wm{self.pa}"
        if self.cls == CLASS_ALL:
            return f"r{self.pa}"
        other = {CLASS_EVEN: "o", CLASS_ODD: "e", CLASS_MASK: "u"}[self.cls]
        return f"r({letter}{self.pa} {other}{self.pb})"


# ----------------------------------------------------------------------------
# Notation parser
# ----------------------------------------------------------------------------
# Forms: r0, w1, w1e, w0o, wm1, r(e1 o0), r(m1 u0).
_SIMPLE_RE = re.compile(r"^([rw])(m?)([01])([eo]?)$")
_SPLIT_RE = re.compile(r"^r\(([eom])([01]) ([eou])([01])\)$")


def parse_op(text):
    split = _SPLIT_RE.match(text)
    if split:
        return Op(read=True, cls=_CLASS_LETTER[split.group(1)], pa=int(split.group(2)), pb=int(split.group(4)))
    simple = _SIMPLE_RE.match(text)
    if not simple:
        raise ValueError(f"bad op notation {text!r}")
    kind, mask_letter, polarity, suffix = simple.groups()
    cls = _CLASS_LETTER[mask_letter or suffix]
    value = int(polarity)
    # class B of a read is empty for class ALL, so PB repeats PA there
    return Op(read=(kind == "r"), cls=cls, pa=value, pb=value if cls == CLASS_ALL else 0)


def parse_element(text):
    return tuple(parse_op(item) for item in re.findall(r"r\([^)]*\)|[rw]m?[01][eo]?", text))


# ----------------------------------------------------------------------------
# ROM contents
# ----------------------------------------------------------------------------
ROM_NOTATION = (
    "w0",
    "w1",
    "r0",
    "r1",
    "r0 w1",
    "r1 w0",
    "r0 w1 r1",
    "r1 w0 r0",
    "r0 w1 w0 w1",
    "r1 w0 w1",
    "r1 w0 w1 w0",
    "r0 w1 w0",
    "r0 w1 r1 w0 r0 w1",
    "r0 r0 w0 r0 w1",
    "r1 r1 w1 r1 w0",
    "w1e r(e1 o0)",
    "w1o r1",
    "w0e r(e0 o1)",
    "w0o r0",
    "wm1 r(m1 u0)",
    "wm0 r0",
)

ROM = tuple(parse_element(text) for text in ROM_NOTATION)
ROM_USED = len(ROM)
