import numpy as np

# 38.212 clause 5.1 generator polynomials, without the leading term
POLY = {"24A": (24, 0x864CFB), "24B": (24, 0x800063), "16": (16, 0x1021)}

CRC16_TBS_MAX = 3824


def _table(length, poly):
    table = []
    for byte in range(256):
        reg = byte << (length - 8)
        for _ in range(8):
            reg = ((reg << 1) ^ poly) if reg >> (length - 1) & 1 else reg << 1
        table.append(reg & ((1 << length) - 1))
    return table


TABLES = {name: _table(*spec) for name, spec in POLY.items()}


def remainder(bits, name):
    """CRC register after shifting in the bits, initial state 0 and no final xor."""
    length, poly = POLY[name]
    mask = (1 << length) - 1
    bits = np.asarray(bits, dtype=np.uint8)
    whole = bits.size - bits.size % 8
    reg = 0
    table = TABLES[name]
    for byte in np.packbits(bits[:whole]).tolist():
        reg = ((reg << 8) & mask) ^ table[(reg >> (length - 8)) ^ byte]
    for bit in bits[whole:].tolist():
        reg = ((reg << 1) ^ poly) & mask if (reg >> (length - 1)) ^ bit else (reg << 1) & mask
    return reg


def parity_bits(bits, name):
    length = POLY[name][0]
    reg = remainder(bits, name)
    return np.array([(reg >> (length - 1 - i)) & 1 for i in range(length)], dtype=np.uint8)


def attach(bits, name):
    bits = np.asarray(bits, dtype=np.uint8)
    return np.concatenate([bits, parity_bits(bits, name)])


def check(bits, name):
    return remainder(bits, name) == 0


def tb_crc_name(tbs):
    return "16" if tbs <= CRC16_TBS_MAX else "24A"


def tb_crc_length(tbs):
    return POLY[tb_crc_name(tbs)][0]


def cb_crc_length(c):
    return POLY["24B"][0] if c > 1 else 0
