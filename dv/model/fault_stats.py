#!/usr/bin/env python3
# ============================================================================
# fault_stats.py : fault detection statistics of the shipped programs
# ============================================================================
import argparse
import os
import sys
from multiprocessing import Pool
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from astmodel import Case, Fault, cluster, run  # noqa: E402
from astmodel.inject import CLASSES, FaultPicker  # noqa: E402
from astmodel.shipped import NPSF, SHIPPED, order_registers, without_inversion  # noqa: E402

GEOMETRY = 4                 # test cluster with groups of 64, 32, 48 and 16 words
NPSF_GEOMETRY = 1            # 64 words in 8 rows, for the NPSF coverage
DECODER_OPEN_TARGET = 0.95   # required detection of decoder-open faults per group
RETENTION_CYCLES = 512
RETENTION_PAUSE = 1024
SEED = 0x5EED
NPSF_SEEDS = (0x0001, 0x5A5A, 0xBEEF, 0x1234)

# Register writes of each shipped program as used here
PROGRAMS = {
    "power-on March C-": SHIPPED["power_on"],
    "decoder open": SHIPPED["decoder_open"],
    "NPSF": SHIPPED["npsf"],
    "retention": [(0x020, RETENTION_PAUSE), (0x024, RETENTION_PAUSE)] + SHIPPED["retention"],
    "mask test": SHIPPED["mask"],
}


# ----------------------------------------------------------------------------
# One fault per run, with only the faulty port enabled
# ----------------------------------------------------------------------------
def detected(job):
    number, registers, port, fault = job
    item = Case(cluster=number, registers=list(registers) + [(0x010, 1 << port)], start=0x01)
    item.add_fault(port, fault)
    result = run(item)
    if result.error:
        raise SystemExit(f"start refused with code {result.error} for port {port} of cluster {number}")
    return result.passed == 0


def runnable_ports(number, program):
    ports = cluster(number).ports
    if program == "NPSF":
        # automaton order needs a power-of-two row count
        return [port for port in ports if (port.words // port.cmux) & (port.words // port.cmux - 1) == 0]
    return ports


def class_jobs(program, kind, count, seed):
    ports = runnable_ports(GEOMETRY, program)
    jobs = []
    for index in range(count):
        port = ports[index % len(ports)]
        picker = FaultPicker(port, (seed, CLASSES.index(kind), index))
        jobs.append((GEOMETRY, PROGRAMS[program], port.number, picker.make(kind, RETENTION_CYCLES)))
    return jobs


def rate(flags):
    return sum(flags) / len(flags) if flags else 0.0


# ----------------------------------------------------------------------------
# Tables
# ----------------------------------------------------------------------------
def class_table(pool, count, seed):
    print(f"Detection per fault class, {count} single faults per class and program, test cluster {GEOMETRY}")
    print(f"(retention faults decay after {RETENTION_CYCLES} cycles, retention pauses {RETENTION_PAUSE} cycles)")
    print()
    print(f"{'class':8s}" + "".join(f"{name:>20s}" for name in PROGRAMS))
    for kind in CLASSES:
        cells = []
        for program in PROGRAMS:
            flags = pool.map(detected, class_jobs(program, kind, count, seed))
            cells.append(f"{100 * rate(flags):19.1f}%")
        print(f"{kind:8s}" + "".join(cells))
    print()


def npsf_table(pool, cells, seed):
    port = cluster(NPSF_GEOMETRY).ports[0]
    picker = FaultPicker(port, (seed, len(CLASSES)))
    victims = set()
    while len(victims) < min(cells, port.words * port.width):
        victims.add(picker.cell())
    faults = [Fault("npsf", address, bit, value, pattern=pattern)
              for address, bit in sorted(victims) for pattern in range(16) for value in (0, 1)]
    print(f"Static NPSF coverage of the NPSF program, test cluster {NPSF_GEOMETRY} "
          f"({port.words} words, column mux {port.cmux}, {port.width} bits)")
    print(f"{len(victims)} victim cells, every pattern and forced value, {len(faults)} faults per variant")
    print()
    for label, program in (("with random inversion", NPSF), ("without random inversion", without_inversion(NPSF))):
        registers = order_registers(program)
        flags = pool.map(detected, [(NPSF_GEOMETRY, registers, port.number, fault) for fault in faults])
        print(f"  {label:34s} {100 * rate(flags):5.1f}%  ({sum(flags)} of {len(flags)})")

    # runs with different SEED values see different neighbourhood patterns
    union = [False] * len(faults)
    for seed_value in NPSF_SEEDS:
        registers = [(0x03C, seed_value)] + order_registers(NPSF)
        flags = pool.map(detected, [(NPSF_GEOMETRY, registers, port.number, fault) for fault in faults])
        union = [old or new for old, new in zip(union, flags)]
    label = f"inversion, union of {len(NPSF_SEEDS)} SEED values"
    print(f"  {label:34s} {100 * rate(union):5.1f}%  ({sum(union)} of {len(union)})")
    print()


def decoder_open_table(pool):
    geometry = cluster(GEOMETRY)
    print(f"Decoder-open detection of the decoder-open program per group, test cluster {GEOMETRY}")
    print("every address and address bit whose partner address exists, on every port")
    print()
    print(f"{'group':>5s} {'words':>6s} {'ports':>6s} {'faults':>7s} {'detected':>9s} {'rate':>7s}")
    worst = 1.0
    for group in geometry.groups():
        jobs = []
        for port in group.ports:
            for address in range(group.words):
                for bit in range(group.address_bits):
                    if address ^ (1 << bit) < group.words:
                        jobs.append((GEOMETRY, PROGRAMS["decoder open"], port.number, Fault("adof", address, bit)))
        flags = pool.map(detected, jobs)
        worst = min(worst, rate(flags))
        print(f"{group.number:5d} {group.words:6d} {len(group.ports):6d} {len(flags):7d} {sum(flags):9d} "
              f"{100 * rate(flags):6.1f}%")
    print()
    return worst


def main():
    parser = argparse.ArgumentParser(description="Fault detection statistics of the shipped programs.")
    parser.add_argument("--faults", type=int, default=48, help="single faults per class and program")
    parser.add_argument("--npsf-cells", type=int, default=16, help="NPSF victim cells")
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    arguments = parser.parse_args()

    with Pool(arguments.jobs) as pool:
        class_table(pool, arguments.faults, arguments.seed)
        npsf_table(pool, arguments.npsf_cells, arguments.seed)
        worst = decoder_open_table(pool)

    if worst < DECODER_OPEN_TARGET:
        print(f"FAIL decoder-open detection {100 * worst:.1f}% is below {100 * DECODER_OPEN_TARGET:.0f}% in a group")
        return 1
    print(f"PASS decoder-open detection is at least {100 * DECODER_OPEN_TARGET:.0f}% in every group")
    return 0


if __name__ == "__main__":
    sys.exit(main())
