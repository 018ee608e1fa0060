# ============================================================================
# shipped.py : order-file images of the shipped programs
# ============================================================================
from .program import POWER_ON_PROGRAM

END = 0xC0000000

POWER_ON = tuple(word for word in POWER_ON_PROGRAM if word != END)

DECODER_OPEN = (0x00000000, 0x00000304, 0x00000305, 0x00000324, 0x00000325, 0x40000011, 0x00000002)
DECODER_OPEN_LOOP1 = 0x00000000

NPSF = (0x00000540, 0x00000544, 0x00000545, 0x00000564, 0x00000565, 0x00000542)
INVERT = 0x00000040

RETENTION = (0x00000000, 0x80000000, 0x00000004, 0x80000001, 0x00000003)

MASK_TEST = (0x00000000, 0x0000000F, 0x00000010, 0x00000011, 0x00000012, 0x00000013, 0x00000014)
MASK_EXAMPLE = 0x00F0F


def without_inversion(program):
    return tuple(word & ~INVERT if word >> 30 == 0 else word for word in program)


def order_registers(program):
    words = list(program) + [END] * (16 - len(program))
    return [(0x040 + 4 * index, word) for index, word in enumerate(words)]


# Register writes of each program, PAUSE values left to the caller
SHIPPED = {
    "power_on": order_registers(POWER_ON),
    "decoder_open": [(0x02C, DECODER_OPEN_LOOP1)] + order_registers(DECODER_OPEN),
    "npsf": order_registers(NPSF),
    "retention": order_registers(RETENTION),
    "mask": [(0x030, MASK_EXAMPLE)] + order_registers(MASK_TEST),
}
