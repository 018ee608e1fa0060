# ============================================================================
# fault_cases.py : cases for the shipped programs and the newer fault kinds
# ============================================================================
from astmodel import Case, Fault, cluster, run
from astmodel.inject import FaultPicker
from astmodel.orders import sequence
from astmodel.shipped import NPSF, SHIPPED, order_registers, without_inversion
from gen_cases import CTRL_NORMAL, CTRL_RERUN, CTRL_STOP, MARCH_C_MINUS, case, elem, march, pause, program_regs

MIX8 = 4
MIX8_POW2_PORTS = 0xC7


def picked(number, port, seed, kind, count, **options):
    picker = FaultPicker(cluster(number).ports[port], seed)
    return [(port, picker.make(kind, **options)) for _ in range(count)]


def spread_adof(number, seed, per_port):
    faults = []
    for port in cluster(number).ports:
        faults += picked(number, port.number, seed + port.number, "adof", per_port)
    return faults


def first_pass_fails(item):
    """Failing reads of one pass from the reset content, without FIFO limits."""
    fresh = Case(cluster=item.cluster, registers=list(item.registers), start=CTRL_NORMAL)
    fresh.faults = item.faults
    return {(record.port, record.op_number, record.bits) for record in run(fresh, fifo_depth=1 << 20).records}


def rerun_sensitive_tf(number, column, bit):
    """A falling transition fault whose rerun log differs from the first pass."""
    for address in range(cluster(number).ports[0].words):
        fault = Fault("tf", address, bit, 0)
        item = case(number, "", faults=column + [(0, fault)], start=CTRL_RERUN)
        seen = {(record.port, record.op_number, record.bits) for record in run(item).records}
        if seen != first_pass_fails(item):
            return fault
    raise SystemExit("no transition fault gives a rerun that differs from the first pass")


def build_fault_cases():
    cases = {}

    # decoder-open program on four group sizes, one of them 48 words
    dof = SHIPPED["decoder_open"]
    cases["mix8_dof_good"] = case(MIX8, "decoder-open program, good memory", registers=dof, expect_records=False)
    cases["mix8_dof_rerun"] = case(MIX8, "decoder-open program, three decoder opens per port, rerun-and-skip",
                                   registers=dof, faults=spread_adof(MIX8, 400, 3), start=CTRL_RERUN,
                                   expect_records=True)
    cases["mix8_dof_stop"] = case(MIX8, "decoder-open program, decoder opens and a stuck-at, stop-on-fail",
                                  registers=dof, faults=spread_adof(MIX8, 420, 1) + [(3, Fault("saf", 0x2D, 7, 1))],
                                  start=CTRL_STOP, expect_records=True)
    cases["mix8_dof_normal"] = case(MIX8, "decoder-open program, one decoder open in the last group",
                                    registers=dof, faults=[(6, Fault("adof", 0x6, 3))], expect_records=True)
    cases["st4_dof_rerun"] = case(7, "decoder-open program on 16, 32, 24 and 16 words, rerun-and-skip",
                                  registers=dof, faults=spread_adof(7, 440, 2), start=CTRL_RERUN,
                                  expect_records=True)

    # NPSF program with and without random inversion
    for label, program in (("inv", NPSF), ("noinv", without_inversion(NPSF))):
        registers = [(0x03C, 0x5A5A)] + order_registers(program)
        cases[f"a6_npsf_{label}"] = case(1, f"NPSF program ({label}), eight neighbourhood faults",
                                         registers=registers, faults=picked(1, 0, 500, "npsf", 8),
                                         start=CTRL_RERUN)
        cases[f"a4_npsf_{label}"] = case(0, f"NPSF program ({label}), six neighbourhood faults",
                                         registers=registers, faults=picked(0, 0, 510, "npsf", 6),
                                         start=CTRL_RERUN)
    mixed = picked(MIX8, 0, 520, "npsf", 2) + picked(MIX8, 1, 521, "npsf", 2) + picked(MIX8, 7, 522, "npsf", 2)
    cases["mix8_npsf_inv"] = case(MIX8, "NPSF program on the power-of-two groups, neighbourhood faults",
                                  registers=[(0x010, MIX8_POW2_PORTS)] + SHIPPED["npsf"], faults=mixed,
                                  start=CTRL_RERUN)
    # the west neighbour of bit 1 column 0 is bit 0 of the last column
    cases["a4_npsf_wrap"] = case(0, "NPSF program, victim whose west neighbour is in the previous bit",
                                 registers=SHIPPED["npsf"],
                                 faults=[(0, Fault("npsf", 0x4, 1, 1, pattern=0x1)),
                                         (0, Fault("npsf", 0xB, 0, 0, pattern=0xF))], start=CTRL_RERUN)

    # retention program, decay on both sides of the exact pause length
    retention = SHIPPED["retention"]
    ret_faults = [(0, Fault("ret", 0x2, 4, 0, cycles=58)), (0, Fault("ret", 0x9, 1, 1, cycles=50)),
                  (0, Fault("ret", 0x4, 6, 1, cycles=20))]
    cases["a4_ret_long"] = case(0, "retention program, PAUSE0 40, PAUSE1 3",
                                registers=[(0x020, 40), (0x024, 3)] + retention, faults=ret_faults,
                                expect_records=True)
    cases["a4_ret_short"] = case(0, "retention program, both pauses one cycle",
                                 registers=[(0x020, 1), (0x024, 1)] + retention, faults=ret_faults,
                                 expect_records=True)
    # address 3: w0 at op 3, r0 at op 22 after PAUSE0 = 10, so 29 cycles pass;
    # w1 at op 23, r1 at op 51 after PAUSE1 = 7, so 35 cycles pass
    edge_faults = [(0, Fault("ret", 0x3, 0, 0, cycles=29)), (0, Fault("ret", 0x3, 1, 0, cycles=30)),
                   (0, Fault("ret", 0x3, 2, 1, cycles=35)), (0, Fault("ret", 0x3, 3, 1, cycles=36))]
    cases["a4_ret_edge"] = case(0, "retention faults one cycle either side of the pause length",
                                registers=[(0x020, 10), (0x024, 7)] + retention, faults=edge_faults,
                                expect_records=True)
    cases["a4_ret_stop"] = case(0, "retention program, stop-on-fail",
                                registers=[(0x020, 40), (0x024, 3)] + retention, faults=ret_faults,
                                start=CTRL_STOP, expect_records=True)
    mix_ret = (picked(MIX8, 1, 600, "ret", 2, retention_cycles=90) + picked(MIX8, 4, 601, "ret", 2, retention_cycles=70)
               + picked(MIX8, 6, 602, "ret", 2, retention_cycles=30))
    cases["mix8_ret"] = case(MIX8, "retention program on every group, PAUSE0 50, PAUSE1 20",
                             registers=[(0x020, 50), (0x024, 20)] + retention, faults=mix_ret, start=CTRL_RERUN)

    # mask test with MASK 0x00F0F and stuck write enables
    mask = SHIPPED["mask"]
    cases["a6_masktest_good"] = case(1, "mask test, MASK 0x00F0F, good memory", registers=mask,
                                     expect_records=False)
    cases["a6_masktest_wm0"] = case(1, "mask test, write enable of bit 5 stuck at 0", registers=mask,
                                    faults=[(0, Fault("wm", 0, 5, 0))], expect_records=True)
    cases["a6_masktest_wm1"] = case(1, "mask test, write enable of bit 9 stuck at 1", registers=mask,
                                    faults=[(0, Fault("wm", 0, 9, 1))], expect_records=True)
    wide_mask = [(0x030, 0x0F0F3C3C), (0x034, 0x12345678), (0x038, 0xA5)] + order_registers(
        [word for _, word in mask[1:8]])
    cases["l2_masktest_wm"] = case(2, "mask test with a 72-bit MASK, stuck write enables in bits 33 and 70",
                                   registers=wide_mask,
                                   faults=[(0, Fault("wm", 0, 0x46, 0)), (0, Fault("wm", 0, 0x21, 1))],
                                   start=CTRL_RERUN, expect_records=True)
    cases["mix8_masktest_wm"] = case(MIX8, "mask test on every group, stuck write enables on three ports",
                                     registers=mask,
                                     faults=[(0, Fault("wm", 0, 0x40, 1)), (3, Fault("wm", 0, 0x11, 0)),
                                             (7, Fault("wm", 0, 0x27, 1))],
                                     start=CTRL_RERUN, expect_records=True)

    # rerun-and-skip: two ports overflow on one op, then the 16th record and an overflow on one op
    both = [(0, Fault("saf", a, 0x40, 1)) for a in range(32)] + [(1, Fault("saf", a, 2, 1)) for a in range(32)]
    cases["g2_rerun_pair_full"] = case(6, "both ports fail on every read, the FIFO fills on a record pair",
                                       faults=both, start=CTRL_RERUN)
    split = [(0, Fault("saf", a, 0x40, 1)) for a in range(32)] + [(1, Fault("saf", 0xF, 2, 1))]
    cases["g2_rerun_split"] = case(6, "16th record from port 0 and overflow from port 1 on one op",
                                   faults=split, start=CTRL_RERUN)

    # final read at latency 3 in a group with a latency 1 port
    final = [(1, Fault("cfid", 0x1E, 0, 0, 0x1F, 0, 1))]
    cases["g2_final_read_lat3"] = case(6, "fail on the final read only, latency 3 port of a mixed group",
                                       faults=final, expect_records=True)
    cases["g2_final_read_lat3_stop"] = case(6, "fail on the final read only, latency 3 port, stop-on-fail",
                                            faults=final, start=CTRL_STOP, expect_records=True)

    # write and read of one address across element boundaries in automaton order
    up = sequence(5, cluster(1).groups()[0].rows, cluster(1).ports[0].cmux, 0)
    cases["a6_automaton_boundary"] = case(
        1, "automaton order, write then read of the last up address across an element boundary",
        registers=program_regs(march(MARCH_C_MINUS, order=5)),
        faults=[(0, Fault("tf", int(up[-1]), 3, 0)), (0, Fault("tf", int(up[0]), 6, 1))], expect_records=True)

    # one-cycle pause between a 2^i up element and a 2^i down element
    pow2 = [elem(0), elem(4, order=3), pause(0), elem(5, down=1, order=3), elem(2)]
    last = int(sequence(3, 4, 4, 0, 2)[-1])
    cases["a4_pow2_pause1"] = case(0, "one-cycle pause between 2^2 up and 2^2 down elements",
                                   registers=[(0x020, 1), (0x02C, 0x0102)] + program_regs(pow2),
                                   faults=[(0, Fault("tf", last, 2, 1))], expect_records=True)

    # rerun with a transition fault that differs from the first pass, and a stuck column
    # A stuck column of 64 words overflows inside the first read element, so a
    # rerun starts with cells that the stopped pass had already inverted.
    column = [(0, Fault("saf", address, 3, 1)) for address in range(64)]
    cases["a6_rerun_tf_differs"] = case(1, "rerun-and-skip, stuck column and a transition fault that the rerun "
                                           "meets from another start content",
                                        faults=column + [(0, rerun_sensitive_tf(1, column, 5))], start=CTRL_RERUN)
    return cases

