# ==============================================================================
# secded.py : check bits and decoding of code SRAM words
# ==============================================================================

DATA_BITS = 64
CHECK_BITS = 8

CLEAN, SINGLE, DOUBLE = 0, 1, 2


# ------------------------------------------------------------------------------
# Code
# ------------------------------------------------------------------------------

def _columns():
    """Hsiao columns: the 56 values of weight three in order, then 0x1F rotated."""
    columns = [value for value in range(1 << CHECK_BITS) if bin(value).count("1") == 3]
    for shift in range(DATA_BITS - len(columns)):
        columns.append(((0x1F << shift) | (0x1F >> (CHECK_BITS - shift))) & 0xFF)
    return columns


COLUMNS = _columns()


def encode(data):
    check = 0
    for bit in range(DATA_BITS):
        if (data >> bit) & 1:
            check ^= COLUMNS[bit]
    return check


def syndrome(data, check):
    return encode(data) ^ check


def decode(data, check):
    """Delivered data, outcome and the index of a corrected bit (72-bit numbering)."""
    value = syndrome(data, check)
    if value == 0:
        return data, CLEAN, None
    if value in COLUMNS:
        bit = COLUMNS.index(value)
        return data ^ (1 << bit), SINGLE, bit
    if bin(value).count("1") == 1:
        return data, SINGLE, DATA_BITS + value.bit_length() - 1
    return data, DOUBLE, None


def word(data):
    """The 72 stored bits of a clean word: check bits in 71:64, data in 63:0."""
    return (encode(data) << DATA_BITS) | data
