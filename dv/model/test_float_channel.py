# ==============================================================================
# test_float_channel.py : self-checks of the floating-point channel model
# ==============================================================================

import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
if sys.path and Path(sys.path[0] or ".").resolve() == ROOT / "dv" / "model":
    sys.path[0] = str(ROOT)

import numpy as np

from dv.model import float_channel as floating
from dv.model import giove
from dv.model import loop_theory as theory

FS = 30.69e6
CHIP_RATE = 1.023e6
CARRIER = 1575.42e6
PERIOD = 30690


# ------------------------------------------------------------------------------
# Staging words
# ------------------------------------------------------------------------------

def staging(code, start, doppler, code_frac=0.0, phase=0.0, pll=(0, 0, 0), dll=(0, 0)):
    """Staging words of a BPSK pilot and data on one Gold code, 1 ms, closed loops."""
    words = [0] * floating.STAGING_WORDS

    def put(offset, value):
        words[offset // 4] = int(value) & floating.MASK32

    for base in (0x00, 0x24):
        put(base + 0x00, code.length | (code.stages << 16))
        put(base + 0x04, code.taps1 | (code.taps2 << 16))
        put(base + 0x08, code.init1 | (code.init2 << 16))
    put(0x48, 1 | (1 << 16))
    put(0x4C, 4 | (8 << 8))
    put(0x50, 1)
    put(0x54, round(CHIP_RATE / FS * 2 ** 32))
    put(0x58, round(CHIP_RATE / CARRIER * 2 ** 28))
    put(0x5C, round(doppler / FS * 2 ** 32))
    put(0x60, round(phase * 2 ** 32))
    put(0x64, round(code_frac * 2 ** 32))
    put(0x68, start)
    put(0x6C, start >> 32)
    put(0x70, 3 << 8)
    for offset, value in zip((0x74, 0x78, 0x7C), pll):
        put(offset, value)
    for offset, value in zip((0x88, 0x8C), dll):
        put(offset, value)
    return words


def unquantized(code, count, start, doppler, rate, code_start, carrier_start):
    """Data and pilot on one code, in phase, as floats with no front end."""
    time = (np.arange(count) - start) / FS
    carrier = carrier_start + doppler * time + 0.5 * rate * time * time
    chips = code_start + CHIP_RATE * time + CHIP_RATE / CARRIER * (carrier - carrier_start)
    values = 1.0 - 2.0 * code.chips[np.floor(chips).astype(np.int64) % code.length]
    wave = values * np.exp(2j * np.pi * carrier)
    return wave.real, wave.imag, chips, carrier


def loops(pll_bandwidth, dll_bandwidth):
    carrier = theory.carrier_coefficients(pll_bandwidth, 0.0, 1e-3)
    code = theory.code_coefficients(dll_bandwidth, 1e-3, theory.early_late_slope((1, 0, 0), 4))
    return ((carrier["pll1"], carrier["pll2"], carrier["pll3"]),
            (code["dll1"], code["dll2"]))


# ------------------------------------------------------------------------------
# Tests
# ------------------------------------------------------------------------------

def test_gold_chips():
    for name in giove.NAMES:
        code = giove.code(name)
        chips = floating.gold_chips(code.stages, code.length, code.taps1, code.taps2,
                                    code.init1, code.init2)
        assert np.array_equal(chips, code.chips), name


def test_decode_fields():
    code = giove.code("gps_ca_1")
    setup = floating.decode(staging(code, 5000, -1200.0, code_frac=0.25, phase=0.5))
    assert setup.start == 5000 and setup.epochs == 1 and setup.early == 4
    assert setup.very_early == 8 and setup.pilot_weights == (1, 0, 0)
    assert setup.init_code_frac == 1 << 30 and setup.init_phase == 1 << 31
    assert setup.init_carrier < 0 and setup.reference.length == 1023


def test_exact_start_holds():
    """A channel started on the exact phases of a clean signal keeps them. The
    limits allow for the rounding of the rate words and lie far below one
    sample (0.033 chip and, at 15 kHz, 0.0005 cycle)."""
    code = giove.code("gps_ca_1")
    start = 3000
    pll, dll = loops(15.0, 1.0)
    in_phase, quadrature, chips, carrier = unquantized(code, 60 * PERIOD, start, 15000.0, 0.0,
                                                       0.25, 0.375)
    setup = floating.decode(staging(code, start, 15000.0, code_frac=0.25, phase=0.375,
                                    pll=pll, dll=dll))
    channel = floating.FloatChannel(setup, floating.band_samples(in_phase, quadrature))
    for sample in range(start, 58 * PERIOD, 7 * PERIOD + 123):
        code_phase, carrier_phase = channel.phases(sample)
        assert abs(code_phase - chips[sample]) < 5e-4, sample
        assert abs(carrier_phase - carrier[sample]) < 1e-4, sample


def test_boundaries_on_epochs():
    """Every integration ends on the sample at which the reference chip index wraps."""
    code = giove.code("gps_ca_1")
    in_phase, quadrature, _, _ = unquantized(code, 12 * PERIOD, 0, 0.0, 0.0, 0.5, 0.0)
    setup = floating.decode(staging(code, 0, 0.0, code_frac=0.5))
    channel = floating.FloatChannel(setup, floating.band_samples(in_phase, quadrature))
    channel.run(10 * PERIOD)
    for number, entry in enumerate(channel.integrations, 1):
        before = entry.code + entry.rate * (entry.boundary - 1 - entry.first)
        at = entry.code + entry.rate * (entry.boundary - entry.first)
        assert np.floor(before) == number * 1023 - 1 and np.floor(at) == number * 1023


def test_pull_in_with_rate():
    """A 100 Hz/s signal started 2 Hz and 0.02 cycle off is pulled in. The
    third-order loop of the datapath specification rings with a period near
    0.18 s at 40 Hz, so the limit holds the ringing and no slip."""
    code = giove.code("gps_ca_1")
    start = 1000
    pll, dll = loops(40.0, 1.0)
    in_phase, quadrature, chips, carrier = unquantized(code, 150 * PERIOD, start, -9000.0,
                                                       100.0, 0.0, 0.1)
    setup = floating.decode(staging(code, start, -9002.0, phase=0.12, pll=pll, dll=dll))
    channel = floating.FloatChannel(setup, floating.band_samples(in_phase, quadrature))
    for sample in range(5 * PERIOD, 148 * PERIOD, 4 * PERIOD):
        code_phase, carrier_phase = channel.phases(sample)
        assert abs(carrier_phase - carrier[sample]) < 0.04, sample
        assert abs(code_phase - chips[sample]) < 0.002, sample


def test_costas_on_data():
    """A Costas loop on the data prompt holds the carrier through unknown data
    bits, within half a cycle."""
    code = giove.code("gps_ca_1")
    start = 2000
    pll, dll = loops(15.0, 1.0)
    in_phase, quadrature, chips, carrier = unquantized(code, 100 * PERIOD, start, 4000.0, 0.0,
                                                       0.5, 0.2)
    bits = np.random.default_rng(7).choice((-1.0, 1.0), 6)
    epoch = start + np.ceil((20 * 1023 - 0.5) * FS / CHIP_RATE)
    sign = bits[np.clip((np.arange(len(in_phase)) - epoch) // (20 * PERIOD) + 1, 0, 5)
                .astype(np.int64)]
    words = staging(code, start, 4000.0, code_frac=0.5, phase=0.2, pll=pll, dll=dll)
    words[0x48 // 4] = 1 << 16
    words[0x70 // 4] |= 1 << 2
    channel = floating.FloatChannel(floating.decode(words),
                                    floating.band_samples(in_phase * sign, quadrature * sign))
    for sample in range(start, 98 * PERIOD, 5 * PERIOD + 77):
        _, carrier_phase = channel.phases(sample)
        error = (carrier_phase - carrier[sample] + 0.25) % 0.5 - 0.25
        assert abs(error) < 1e-3, sample


if __name__ == "__main__":
    tests = [value for key, value in sorted(globals().items())
             if key.startswith("test_") and callable(value)]
    for test in tests:
        test()
        print(f"pass {test.__name__}")
