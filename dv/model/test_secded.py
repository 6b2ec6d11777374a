# ==============================================================================
# test_secded.py : self-checks of the code SRAM check bits and memory images
# ==============================================================================

import random
import sys
from pathlib import Path

# Keep signal.py in this folder from hiding the standard signal module
ROOT = Path(__file__).resolve().parents[2]
if sys.path and Path(sys.path[0] or ".").resolve() == ROOT / "dv" / "model":
    sys.path[0] = str(ROOT)

import numpy as np

from dv.model import chan_model as model
from dv.model import secded

# ------------------------------------------------------------------------------
# Check bits
# ------------------------------------------------------------------------------


def test_columns_as_specified():
    columns = secded.COLUMNS
    assert columns[:3] == [0x07, 0x0B, 0x0D] and columns[55] == 0xE0
    assert columns[56:] == [0x1F, 0x3E, 0x7C, 0xF8, 0xF1, 0xE3, 0xC7, 0x8F]
    assert len(set(columns)) == 64 and all(bin(value).count("1") % 2 for value in columns)
    for row in range(secded.CHECK_BITS):
        assert sum((value >> row) & 1 for value in columns) == 26


def test_zero_word():
    assert secded.encode(0) == 0 and secded.word(0) == 0


def test_every_single_and_double_error():
    generator = random.Random(4)
    for _ in range(6):
        data = generator.getrandbits(64)
        stored = secded.word(data)
        assert secded.decode(data, stored >> 64) == (data, secded.CLEAN, None)
        for first in range(72):
            flipped = stored ^ (1 << first)
            seen = secded.decode(flipped & ((1 << 64) - 1), flipped >> 64)
            assert seen == (data, secded.SINGLE, first), (hex(data), first, seen)
            for second in range(first + 1, 72):
                double = flipped ^ (1 << second)
                value, outcome, _ = secded.decode(double & ((1 << 64) - 1), double >> 64)
                assert outcome == secded.DOUBLE and value == double & ((1 << 64) - 1)


# ------------------------------------------------------------------------------
# Memory images
# ------------------------------------------------------------------------------


def test_chip_words_round_trip():
    chips = np.random.default_rng(1).integers(0, 2, 10177).astype(np.uint8)
    words = model.chip_words(chips)
    assert len(words) == 160 and words[-1] >> 1 == 0
    image = [0] * 7 + words
    assert np.array_equal(model.image_chips(image, 7, len(chips)), chips)
    assert (words[0] & 1) == chips[0] and ((words[1] >> 3) & 1) == chips[67]


def test_memory_checks():
    assert model.Generator(memory=1, base=4096 - 160, length=10230).valid()
    assert not model.Generator(memory=1, base=4096 - 159, length=10230).valid()
    assert not model.Generator(memory=1, length=10231).valid()
    assert not model.Generator(memory=1, length=0).valid()
    assert model.Generator(memory=1, length=1, stages=3).valid()


if __name__ == "__main__":
    failures = 0
    for name, function in sorted(globals().items()):
        if name.startswith("test_") and callable(function):
            try:
                function()
                print(f"PASS  {name}")
            except AssertionError as error:
                failures += 1
                print(f"FAIL  {name}: {error}")
    sys.exit(1 if failures else 0)
