#!/usr/bin/env python3
# ============================================================================
# gen_lbist_cfg.py : logic BIST configuration rows and constant tables
# ============================================================================
"""Write rtl/lbist/cfg/ast_lbist_cfg.vh from the row list below, or check the
committed file. The check reads the committed constants back and tests them
on their own: both polynomials primitive, compactor columns distinct and of
odd weight, phase shifter channel separation of at least LMAX, no linear
dependence among up to three chain inputs within four shifts in either
mode, MISR input stages that never map one chain's error onto another's
within LMAX shifts, and the production row's reset I against the ring's
spreading depth. A row that fails a check is never written."""

import argparse
import itertools
import pathlib
import random
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
OUT = ROOT / "rtl" / "lbist" / "cfg" / "ast_lbist_cfg.vh"
SCRIPT = "scripts/gen_lbist_cfg.py"

WIDTH = 32
MASK32 = (1 << WIDTH) - 1
TAP_W = 5
PS_TAPS = 3
MAX_CH = 128
MAX_E = 8
MAX_K = 8
WINDOW = 4
TAP_DRAWS = 20000

# ----------------------------------------------------------------------------
# Rows
# ----------------------------------------------------------------------------
# Reset settings: seed, N, L, D, I, S, P, golden, chain mask. The golden of a
# test row is the reference model's signature of the row's reset run on the
# testbench core of that row; the production golden is the integrator's.
ROWS = [
    dict(name="PROD", ch=64, e=4, k=8, lchain=512, lmax=512, encoding_target=True,
         seed=0x6A09E667, n=2048, l=512, d=1, i=15, s=4, p=2, golden=0x00000000, mask=0),
    dict(name="MINIMAL", ch=8, e=1, k=4, lchain=16, lmax=16,
         seed=0x00000001, n=8, l=16, d=1, i=15, s=1, p=1, golden=0x61C40C56, mask=0),
    dict(name="ONEFLOP", ch=8, e=2, k=4, lchain=1, lmax=16,
         seed=0xBB67AE85, n=16, l=1, d=1, i=4, s=2, p=2, golden=0x55558992, mask=0),
    dict(name="LARGE", ch=128, e=8, k=8, lchain=64, lmax=4096,
         seed=0x3C6EF372, n=4, l=64, d=1, i=8, s=4, p=2, golden=0xB9E06AA0, mask=0),
    dict(name="SMALL", ch=16, e=2, k=5, lchain=24, lmax=64,
         seed=0xA54FF53A, n=32, l=24, d=1, i=8, s=2, p=2, golden=0x044BC076, mask=0),
    dict(name="E1", ch=16, e=1, k=6, lchain=32, lmax=64,
         seed=0x510E527F, n=16, l=32, d=2, i=15, s=3, p=1, golden=0x31F67F06, mask=0),
    dict(name="E8", ch=32, e=8, k=8, lchain=32, lmax=128,
         seed=0x9B05688C, n=16, l=32, d=1, i=8, s=1, p=3, golden=0x027CEE3E, mask=0),
    # CH above 2^(K-1): refused at elaboration, never given tables
    dict(name="OVERSIZE", ch=16, e=2, k=4, lchain=16, lmax=16, refused=True,
         seed=0x1F83D9AB, n=4, l=16, d=1, i=8, s=1, p=1, golden=0x00000000, mask=0),
]


# ----------------------------------------------------------------------------
# GF(2) helpers
# ----------------------------------------------------------------------------
def parity(value):
    return bin(value).count("1") & 1


def galois_step(state, poly):
    """Internal-XOR step: stage 0 takes stage 31, stage i takes stage i - 1
    XOR stage 31 where bit i of poly is set (bit 0 is always set)."""
    msb = (state >> (WIDTH - 1)) & 1
    return ((state << 1) & MASK32) ^ (poly if msb else 0)


def transpose_step(functional, poly):
    """A functional v on the state becomes v * A after one step."""
    return (functional >> 1) | (parity(functional & poly) << (WIDTH - 1))


def is_primitive(poly):
    import galois  # pylint: disable=import-outside-toplevel
    return galois.Poly.Int((1 << WIDTH) | poly).is_primitive()


# ----------------------------------------------------------------------------
# Chain input cells
# ----------------------------------------------------------------------------
# A chain input cell is a linear form over GF(2), held as a bit mask. In
# self-test mode its variables are the ring state at the window's first
# shift. In compression mode they are the channel bits of the load, because
# the ring starts each load from 0 and takes the reset I initialization
# words before the first shift word.
def symbolic_step(state, ring, inj, word, e):
    top = state[WIDTH - 1]
    nxt = [top] + [state[t - 1] ^ (top if (ring >> t) & 1 else 0) for t in range(1, WIDTH)]
    for channel, tap in enumerate(inj):
        nxt[tap] ^= 1 << (word * e + channel)
    return nxt


def gf2_rank(forms):
    pivots = {}
    for form in forms:
        while form:
            top = form.bit_length() - 1
            if top not in pivots:
                pivots[top] = form
                break
            form ^= pivots[top]
    return len(pivots)


def cell_windows(row, ring, inj):
    """Windows of WINDOW shifts as (mode, first shift, stage forms per shift).

    Self-test windows all look alike, so one stands for them, with shifts
    counted from its start. Compression windows are taken from the load's
    first shift until the ring state ahead of the window has full rank. From
    there on a window's forms are those of a free state and the window's own
    words, the same for every later window."""
    stages = [1 << t for t in range(WIDTH)]
    selftest = []
    for _ in range(WINDOW):
        selftest.append(stages)
        stages = [transpose_step(v, ring) for v in stages]
    windows = [("self-test", 0, selftest)]

    e = row["e"]
    state = [0] * WIDTH
    for word in range(row["i"]):
        state = symbolic_step(state, ring, inj, word, e)
    ahead = [state]
    shifts = []
    for first in range(row["lmax"] - WINDOW + 1):
        while len(shifts) < first + WINDOW:
            state = symbolic_step(state, ring, inj, row["i"] + len(shifts), e)
            shifts.append(state)
            ahead.append(state)
        windows.append(("compression", first, shifts[first:first + WINDOW]))
        if gf2_rank(ahead[first]) == WIDTH:
            break
    return windows


def cell_form(stages, chain):
    form = 0
    for tap in chain:
        form ^= stages[tap]
    return form


class WindowSet:
    """Forms and pair sums of the chains placed so far in one window."""

    def __init__(self, window):
        self.stages = window[2]
        self.forms = set()
        self.pairs = set()

    def chain_cells(self, chain):
        return [cell_form(stages, chain) for stages in self.stages]

    def fits(self, new):
        for n, form in enumerate(new):
            if form == 0 or form in self.forms or form in self.pairs or form in new[:n]:
                return False
            for m in range(n):
                pair = form ^ new[m]
                if pair in self.forms or pair in new[m + 1:n]:
                    return False
        return True

    def add(self, new):
        for form in new:
            self.pairs.update(form ^ other for other in self.forms)
            self.forms.add(form)


def dependent_cells(cells):
    """Sets of up to three cells, given as (form, label), whose forms are
    linearly dependent."""
    owner = {}
    found = set()
    for form, label in cells:
        if form == 0:
            found.add((label,))
        owner.setdefault(form, []).append(label)
    for form, labels in owner.items():
        if form:
            found.update(pair for pair in itertools.combinations(labels, 2))
    for (first, a), (second, b) in itertools.combinations(cells, 2):
        third = first ^ second
        if third in (0, first, second):
            continue
        for c in owner.get(third, ()):
            found.add(tuple(sorted((a, b, c))))
    return found


# ----------------------------------------------------------------------------
# Table choice
# ----------------------------------------------------------------------------
def random_primitive(rng):
    while True:
        poly = rng.getrandbits(WIDTH) | 1
        if 9 <= bin(poly).count("1") <= 17 and is_primitive(poly):
            return poly


def injection_taps(e):
    return [(j * WIDTH) // e for j in range(e)]


def odd_columns(ch, k):
    cols = []
    for weight in range(1, k + 1, 2):
        for combo in itertools.combinations(range(k), weight):
            cols.append(sum(1 << b for b in combo))
    return cols[:ch]


def choose_taps(rng, row, ring, inj):
    """Draw each chain's taps until its sequence keeps LMAX shifts away from
    every chain drawn before, in both directions, and its cells add no short
    dependence in any window."""
    taps = []
    reach = set()
    chosen = set()
    windows = [WindowSet(window) for window in cell_windows(row, ring, inj)]
    draws = 0
    while len(taps) < row["ch"]:
        draws += 1
        if draws > TAP_DRAWS:
            raise RuntimeError(f"{row['name']}: no taps for chain {len(taps)} "
                               f"in {TAP_DRAWS} draws")
        chain = sorted(rng.sample(range(WIDTH), PS_TAPS))
        v = sum(1 << t for t in chain)
        if v in reach:
            continue
        orbit = [v]
        for _ in range(row["lmax"]):
            orbit.append(transpose_step(orbit[-1], ring))
        if chosen.intersection(orbit):
            continue
        cells = [window.chain_cells(chain) for window in windows]
        if not all(window.fits(forms) for window, forms in zip(windows, cells)):
            continue
        for window, forms in zip(windows, cells):
            window.add(forms)
        taps.append(chain)
        chosen.add(v)
        reach.update(orbit)
        draws = 0
    return taps


def choose_tables(row):
    rng = random.Random(f"ast_lbist {row['name']}")
    ring = random_primitive(rng)
    misr = random_primitive(rng)
    while misr == ring:
        misr = random_primitive(rng)
    inj = injection_taps(row["e"])
    taps = choose_taps(rng, row, ring, inj)
    cols = odd_columns(row["ch"], row["k"])
    while True:
        stages = [sum(1 << s for s in rng.sample(range(WIDTH), 2)) for _ in range(row["k"])]
        if not misr_faults(misr, cols, stages, row["lmax"]):
            break
    return dict(ring=ring, inj=inj, taps=taps, cols=cols, misr=misr, stages=stages)


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
def separation_faults(ring, taps, lmax):
    """Chain pairs whose phase shifter sequences are within lmax shifts."""
    functionals = [sum(1 << t for t in chain) for chain in taps]
    owner = {}
    faults = []
    for c, v in enumerate(functionals):
        if v in owner:
            faults.append(f"chains {owner[v]} and {c} have the same taps")
        owner[v] = c
    for c, v in enumerate(functionals):
        w = v
        for dist in range(1, lmax + 1):
            w = transpose_step(w, ring)
            other = owner.get(w)
            if other is not None and other != c:
                faults.append(f"chain {other} repeats chain {c} {dist} shifts later")
    return faults


def cell_text(mode, chain, shift):
    if mode == "self-test":
        return f"chain {chain} at shift t" + (f" + {shift}" if shift else "")
    return f"chain {chain} at shift {shift}"


def dependence_faults(row, ring, inj, taps):
    """Sets of up to three chain input cells within WINDOW shifts whose forms
    are dependent, in self-test mode and in compression mode at the reset I."""
    faults = []
    seen = set()
    for mode, first, stages in cell_windows(row, ring, inj):
        cells = []
        for offset, stage_forms in enumerate(stages):
            for chain, chain_taps in enumerate(taps):
                cells.append((cell_form(stage_forms, chain_taps), (first + offset, chain)))
        for found in sorted(dependent_cells(cells)):
            # a self-test set is reported once, with its earliest shift as t
            if mode == "self-test" and min(shift for shift, _ in found) != 0:
                continue
            if (mode, found) in seen:
                continue
            seen.add((mode, found))
            where = f"{mode} at I {row['i']}" if mode == "compression" else mode
            names = [cell_text(mode, chain, shift) for shift, chain in found]
            if len(names) == 1:
                faults.append(f"{where}: {names[0]} is constant")
            elif len(names) == 2:
                faults.append(f"{where}: {names[0]} equals {names[1]}")
            else:
                faults.append(f"{where}: {names[0]}, {names[1]} and {names[2]} add to 0")
    return faults


def misr_vectors(cols, stages):
    vectors = []
    for col in cols:
        vector = 0
        for k, mask in enumerate(stages):
            if (col >> k) & 1:
                vector ^= mask
        vectors.append(vector)
    return vectors


def misr_faults(misr, cols, stages, lmax):
    """Chain pairs whose single errors cancel in the MISR within lmax shifts."""
    vectors = misr_vectors(cols, stages)
    faults = []
    owner = {}
    for c, u in enumerate(vectors):
        if u == 0:
            faults.append(f"chain {c} enters no MISR stage")
        if u in owner:
            faults.append(f"chains {owner[u]} and {c} enter the same stages")
        owner[u] = c
    for c, u in enumerate(vectors):
        m = u
        for dist in range(1, lmax + 1):
            m = galois_step(m, misr)
            other = owner.get(m)
            if other is not None and other != c:
                faults.append(f"chain {c} cancels chain {other} {dist} shifts later")
    return faults


def spreading_depth(inj):
    """Steps for an injected bit to reach the farthest stage from its tap."""
    return max(min((j - t) % WIDTH for t in inj) for j in range(WIDTH))


def check_row(row, tables):
    faults = []
    name = row["name"]
    if not is_primitive(tables["ring"]):
        faults.append("ring polynomial not primitive")
    if not is_primitive(tables["misr"]):
        faults.append("MISR polynomial not primitive")
    ch, k = row["ch"], row["k"]
    if ch > 1 << (k - 1):
        faults.append(f"CH {ch} above 2^(K-1)")
    cols = tables["cols"]
    if len(set(cols)) != len(cols):
        faults.append("compactor columns not distinct")
    if any(parity(c) == 0 or c >> k for c in cols):
        faults.append("compactor column of even weight or outside K")
    inj = tables["inj"]
    if len(set(inj)) != row["e"]:
        faults.append("injection taps not distinct")
    if any(len(set(t)) != PS_TAPS for t in tables["taps"]):
        faults.append("phase shifter taps not distinct")
    faults += separation_faults(tables["ring"], tables["taps"], row["lmax"])
    faults += dependence_faults(row, tables["ring"], inj, tables["taps"])
    faults += misr_faults(tables["misr"], cols, tables["stages"], row["lmax"])
    if row.get("encoding_target"):
        need = -(-WIDTH // row["e"]) + spreading_depth(inj)
        if row["i"] < need:
            faults.append(f"reset I {row['i']} below ceil(32/E) + spreading depth = {need}")
    return [f"{name}: {f}" for f in faults]


# ----------------------------------------------------------------------------
# Include file
# ----------------------------------------------------------------------------
def hexval(width, value):
    digits = (width + 3) // 4
    return f"{width}'h{value:0{digits}x}"


def pack(values, field):
    word = 0
    for n, v in enumerate(values):
        word |= v << (n * field)
    return word


FIELDS = [
    ("CH", "integer"), ("E", "integer"), ("K", "integer"), ("LCHAIN", "integer"),
    ("LMAX", "integer"),
    ("RING_POLY", 32), ("INJ", MAX_E * TAP_W), ("PS", MAX_CH * PS_TAPS * TAP_W),
    ("COLS", MAX_CH * MAX_K), ("MISR_POLY", 32), ("MISR_IN", MAX_K * WIDTH),
    ("SEED", 32), ("N", 24), ("L", 13), ("D", 5), ("I", 4), ("S", 4), ("P", 3),
    ("GOLDEN", 32), ("MASK", MAX_CH),
]


def row_values(row, tables):
    if tables is None:
        tables = dict(ring=0, inj=[], taps=[], cols=[], misr=0, stages=[])
    return dict(
        CH=row["ch"], E=row["e"], K=row["k"], LCHAIN=row["lchain"], LMAX=row["lmax"],
        RING_POLY=tables["ring"], INJ=pack(tables["inj"], TAP_W),
        PS=pack([t for chain in tables["taps"] for t in chain], TAP_W),
        COLS=pack(tables["cols"], MAX_K), MISR_POLY=tables["misr"],
        MISR_IN=pack(tables["stages"], WIDTH),
        SEED=row["seed"], N=row["n"], L=row["l"], D=row["d"], I=row["i"], S=row["s"],
        P=row["p"], GOLDEN=row["golden"], MASK=row["mask"])


def render(rows_tables):
    out = []
    out.append("// " + "=" * 76)
    out.append("// ast_lbist_cfg.vh : logic BIST configuration rows")
    out.append("// " + "=" * 76)
    out.append(f"// Generated by {SCRIPT} from its row list, which also checks every")
    out.append("// table. Included in the top module body after the CONFIG parameter and")
    out.append("// ast_lbist_defs.vh. Edit the script, never this file.")
    out.append("")
    out.append("// " + "-" * 76)
    out.append("// Row numbers")
    out.append("// " + "-" * 76)
    for n, (row, _) in enumerate(rows_tables):
        out.append(f"localparam integer AST_LBIST_CFG_{row['name']} = {n};")
    for row, tables in rows_tables:
        values = row_values(row, tables)
        out.append("")
        out.append("// " + "-" * 76)
        out.append(f"// Row {row['name']}")
        out.append("// " + "-" * 76)
        for field, kind in FIELDS:
            name = f"AST_LBIST_{row['name']}_{field}"
            if kind == "integer":
                out.append(f"localparam integer {name} = {values[field]};")
            else:
                out.append(f"localparam [{kind}-1:0] {name} = {hexval(kind, values[field])};")
    out.append("")
    out.append("// " + "-" * 76)
    out.append("// Selected row")
    out.append("// " + "-" * 76)
    for field, kind in FIELDS:
        decl = "integer" if kind == "integer" else f"[{kind}-1:0]"
        out.append(f"localparam {decl} AST_LBIST_{field} =")
        for n, (row, _) in enumerate(rows_tables):
            out.append(f"    (CONFIG == {n}) ? AST_LBIST_{row['name']}_{field} :")
        out.append(f"    AST_LBIST_{rows_tables[0][0]['name']}_{field};")
    out.append("")
    out.append("// " + "-" * 76)
    out.append("// Row limits")
    out.append("// " + "-" * 76)
    out.append("localparam integer AST_LBIST_CFG_OK =")
    conds = [
        "CONFIG >= 0", f"CONFIG < {len(rows_tables)}",
        "AST_LBIST_CH >= AST_LBIST_MIN_CH", "AST_LBIST_CH <= AST_LBIST_MAX_CH",
        "AST_LBIST_E >= 1", "AST_LBIST_E <= AST_LBIST_MAX_E",
        "AST_LBIST_K >= 2", "AST_LBIST_K <= AST_LBIST_MAX_K",
        "AST_LBIST_CH <= (1 << (AST_LBIST_K - 1))",
        "AST_LBIST_LMAX >= AST_LBIST_MIN_LMAX", "AST_LBIST_LMAX <= AST_LBIST_MAX_LMAX",
        "AST_LBIST_LCHAIN >= 1", "AST_LBIST_LCHAIN <= AST_LBIST_LMAX",
        "AST_LBIST_SEED != 0", "AST_LBIST_N != 0",
        "AST_LBIST_L >= AST_LBIST_LCHAIN", "AST_LBIST_L <= AST_LBIST_LMAX",
        "AST_LBIST_D >= 1", "AST_LBIST_D <= AST_LBIST_D_MAX",
        "AST_LBIST_S != 0", "AST_LBIST_P >= 1", "AST_LBIST_P <= AST_LBIST_P_MAX",
    ]
    for n, cond in enumerate(conds):
        tail = ";" if n == len(conds) - 1 else " &&"
        out.append(f"    ({cond}){tail}")
    return "\n".join(out) + "\n"


# ----------------------------------------------------------------------------
# Reading the committed file back
# ----------------------------------------------------------------------------
LOCALPARAM = re.compile(r"^localparam\s+(?:integer|\[[^\]]*\])\s+AST_LBIST_(\w+)\s*=\s*([^;]+);")


def read_committed(path):
    values = {}
    for line in path.read_text().splitlines():
        match = LOCALPARAM.match(line.strip())
        if not match:
            continue
        name, text = match.group(1), match.group(2).strip()
        literal = re.fullmatch(r"(\d+)'h([0-9a-fA-F_]+)", text)
        if literal:
            values[name] = int(literal.group(2).replace("_", ""), 16)
        elif re.fullmatch(r"\d+", text):
            values[name] = int(text)
    return values


def unpack(word, field, count):
    return [(word >> (n * field)) & ((1 << field) - 1) for n in range(count)]


def tables_from_values(values, row):
    prefix = row["name"] + "_"
    v = {f: values[prefix + f] for f, _ in FIELDS}
    flat = unpack(v["PS"], TAP_W, v["CH"] * PS_TAPS)
    return dict(ring=v["RING_POLY"], inj=unpack(v["INJ"], TAP_W, v["E"]),
                taps=[flat[c * PS_TAPS:(c + 1) * PS_TAPS] for c in range(v["CH"])],
                cols=unpack(v["COLS"], MAX_K, v["CH"]), misr=v["MISR_POLY"],
                stages=unpack(v["MISR_IN"], WIDTH, v["K"]))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true",
                        help="check the committed file instead of writing it")
    parser.add_argument("-o", "--out", type=pathlib.Path, default=OUT)
    args = parser.parse_args()

    rows_tables = []
    for row in ROWS:
        rows_tables.append((row, None if row.get("refused") else choose_tables(row)))
    text = render(rows_tables)

    if not args.check:
        faults = [f for row, t in rows_tables if t for f in check_row(row, t)]
        if faults:
            print("\n".join(faults))
            return 1
        args.out.write_text(text)
        print(f"wrote {args.out}")
        return 0

    if not args.out.exists():
        print(f"FAIL: {args.out} is missing")
        return 1
    faults = []
    if args.out.read_text() != text:
        faults.append(f"{args.out} differs from what {SCRIPT} writes")
    values = read_committed(args.out)
    for row in ROWS:
        if row.get("refused"):
            continue
        try:
            tables = tables_from_values(values, row)
        except KeyError as missing:
            faults.append(f"{row['name']}: constant {missing} not found")
            continue
        faults += check_row(row, tables)
        windows = len(cell_windows(row, tables["ring"], tables["inj"])) - 1
        print(f"{row['name']}: CH {row['ch']} E {row['e']} K {row['k']} LMAX {row['lmax']}, "
              f"spreading depth {spreading_depth(tables['inj'])}, "
              f"{windows} compression window{'' if windows == 1 else 's'} at I {row['i']}, checked")
    for fault in faults:
        print(f"FAIL: {fault}")
    if not faults:
        print("PASS lbist configuration tables")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
