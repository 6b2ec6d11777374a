# ==============================================================================
# test_loop_theory.py : self-checks of the loop jitter formulas
# ==============================================================================

import sys
from pathlib import Path

# Keep signal.py in this folder from hiding the standard signal module
ROOT = Path(__file__).resolve().parents[2]
if sys.path and Path(sys.path[0] or ".").resolve() == ROOT / "dv" / "model":
    sys.path[0] = str(ROOT)

import numpy as np
from scipy import integrate

from dv.model import giove
from dv.model import loop_theory as theory
from dv.model import signal as stimulus

E1_BAND = 30.69e6


def close(value, expected, tolerance):
    return abs(value / expected - 1.0) < tolerance


# ------------------------------------------------------------------------------
# Chip shapes
# ------------------------------------------------------------------------------

def test_autocorrelation():
    offsets = np.array([0.0, 0.25, 0.5, 0.75, 1.0, 1.5])
    assert np.allclose(theory.autocorrelation("bpsk", offsets),
                       [1.0, 0.75, 0.5, 0.25, 0.0, 0.0])
    assert np.allclose(theory.autocorrelation("boc11", offsets),
                       [1.0, 0.25, -0.5, -0.25, 0.0, 0.0])
    assert np.isclose(theory.autocorrelation("boc61", 1 / 12), -11 / 12)


def test_spectrum_area():
    frequency = np.linspace(-400.0, 400.0, 800001)
    for modulation in ("bpsk", "boc11", "boc61", (0.0, 0.9535, 0.3015)):
        density = theory.spectrum(modulation, frequency)
        area = integrate.trapezoid(density, frequency)
        assert close(area, 1.0, 0.01), (modulation, area)

    # the spectrum and the autocorrelation form a Fourier pair
    for offset in (0.1, 0.3):
        value = integrate.trapezoid(theory.spectrum("boc11", frequency)
                             * np.cos(2 * np.pi * frequency * offset), frequency)
        assert abs(value - theory.autocorrelation("boc11", offset)) < 0.01


# ------------------------------------------------------------------------------
# DLL jitter
# ------------------------------------------------------------------------------

def test_dll_bpsk_closed_form():
    for spacing in (0.125, 0.25, 0.5, 1.0):
        for integration in (0.001, 0.02):
            general = theory.dll_jitter(45.0, 1.0, integration, spacing)
            formula = theory.dll_jitter_bpsk(45.0, 1.0, integration, spacing)
            assert close(general, formula, 1e-6)

    coherent = theory.dll_jitter(45.0, 2.0, 0.001, 0.5, coherent=True)
    assert close(coherent, np.sqrt(2.0 * 0.5 / (2 * 10 ** 4.5)), 1e-6)


def test_dll_band_limited():
    # wide front end matches the closed form once D exceeds pi Rc / B
    for spacing in (0.25, 0.5, 1.0):
        limited = theory.dll_jitter(45.0, 1.0, 0.001, spacing, bandwidth=E1_BAND)
        assert close(limited, theory.dll_jitter_bpsk(45.0, 1.0, 0.001, spacing), 0.05)

    # BOC(1,1) tracks with a third of the BPSK variance at narrow spacing
    for spacing in (0.1, 0.25):
        ratio = (theory.dll_jitter(45.0, 1.0, 0.02, spacing, "boc11", coherent=True)
                 / theory.dll_jitter(45.0, 1.0, 0.02, spacing, "bpsk", coherent=True))
        assert close(ratio, 1 / np.sqrt(3), 1e-6)
        limited = theory.dll_jitter(45.0, 1.0, 0.02, spacing, "boc11",
                                    bandwidth=E1_BAND)
        closed = theory.dll_jitter(45.0, 1.0, 0.02, spacing, "boc11")
        assert close(limited, closed, 0.1)


def test_dll_scaling():
    base = theory.dll_jitter(45.0, 1.0, 0.001, 0.5)
    assert close(theory.dll_jitter(45.0, 4.0, 0.001, 0.5), 2 * base, 1e-9)
    assert theory.dll_jitter(45.0, 1.0, 0.001, 0.5, coherent=True) < base
    assert theory.dll_jitter(30.0, 1.0, 0.001, 0.5) > base * np.sqrt(10 ** 1.5)


def test_normalized_discriminator():
    cases = [("bpsk", 0.25, 0.001), ("bpsk", 0.5, 0.001), ("bpsk", 0.5, 0.02),
             ("boc11", 0.125, 0.004), ("boc11", 0.25, 0.02)]
    for modulation, spacing, integration in cases:
        simulated = theory.discriminator_jitter_monte_carlo(
            45.0, 1.0, integration, spacing, modulation)
        formula = theory.dll_jitter(45.0, 1.0, integration, spacing, modulation)
        print(f"{modulation:5s} D {spacing:5.3f} T {integration * 1e3:4.0f} ms  "
              f"formula {formula:.6f}  simulated {simulated:.6f} chips")
        assert close(simulated, formula, 0.05)


def test_acceptance_figures():
    print("45 dB-Hz, Bn 1 Hz, T 1 ms, wide band and 30.69 MHz:")
    for label, modulation, chip_rate, spacing in (
            ("E1 BPSK   D 0.5  ", "bpsk", 1.023e6, 0.5),
            ("E1 BOC11  D 0.25 ", "boc11", 1.023e6, 0.25),
            ("E1 MBOC   D 0.25 ", (0.0, 0.9535, 0.3015), 1.023e6, 0.25),
            ("E5a BPSK  D 0.5  ", "bpsk", 10.23e6, 0.5)):
        wide = theory.dll_jitter(45.0, 1.0, 0.001, spacing, modulation)
        limited = theory.dll_jitter(45.0, 1.0, 0.001, spacing, modulation,
                                    bandwidth=E1_BAND, chip_rate=chip_rate)
        print(f"  {label} {wide:.6f} {limited:.6f} chips")
        assert 0.0 < wide < 0.01 and 0.0 < limited < 0.01


def discriminator_dumps(values, part, code_phase, spacing, dumps):
    early = stimulus.component_wave(part, code_phase + spacing / 2)
    late = stimulus.component_wave(part, code_phase - spacing / 2)
    early = np.abs((values * early).reshape(dumps, -1).sum(axis=1))
    late = np.abs((values * late).reshape(dumps, -1).sum(axis=1))
    return (early - late) / (early + late)


def test_stimulus_discriminator():
    # Open-loop E and L dumps of the quantized stimulus at the true code phase.
    # The sample rate is a whole multiple of both chip rates, so the sampled
    # discriminator carries a bias that follows the sample phase of the chip
    # edges. The noiseless dumps are subtracted to leave the thermal part.
    integration = 0.0002
    block = int(round(integration * stimulus.SAMPLE_RATE))
    dumps = 1000
    cases = (("l1b", "e1", "bpsk", 0.5), ("l1b", "e1", "boc11", 0.25),
             ("e5ai", "e5a", "bpsk", 0.5))
    for name, band, modulation, spacing in cases:
        weights = theory.MODULATIONS[modulation]
        part = stimulus.Component(chips=giove.code(name).chips, weights=weights)
        satellite = stimulus.Satellite(components=[part], cn0=50.0,
                                       carrier=stimulus.BANDS[band]["carrier"],
                                       chip_rate=stimulus.BANDS[band]["chip_rate"],
                                       doppler=1700.0, code_phase=321.3)
        count = block * dumps
        samples = np.arange(count)
        carrier = stimulus.carrier_cycles(satellite, samples)
        wipe = np.exp(-2j * np.pi * (carrier - np.floor(carrier)))
        code_phase = stimulus.code_chips(satellite, samples)

        i_codes, q_codes = stimulus.generate([satellite], count, gain=4.0, seed=11)
        noisy = (stimulus.level(i_codes) + 1j * stimulus.level(q_codes)) * wipe
        clean = stimulus.baseband([satellite], count, noiseless=True) * wipe
        noisy = discriminator_dumps(noisy, part, code_phase, spacing, dumps)
        clean = discriminator_dumps(clean, part, code_phase, spacing, dumps)

        step = 1e-4
        gain = -(theory.autocorrelation(modulation, spacing / 2 + step)
                 - theory.autocorrelation(modulation, spacing / 2 - step)) / (2 * step)
        gain /= theory.autocorrelation(modulation, spacing / 2)
        measured = np.sqrt(2.0 * 1.0 * integration * np.var(noisy - clean)) / gain
        formula = theory.dll_jitter(50.0, 1.0, integration, spacing, modulation)
        print(f"{name:5s} {modulation:5s} D {spacing:4.2f}: formula {formula:.6f}, "
              f"from stimulus {measured:.6f} chips at Bn 1 Hz, sampling bias "
              f"up to {np.max(np.abs(clean)) / gain:.4f} chips")
        assert close(measured, formula, 0.15)


# ------------------------------------------------------------------------------
# Carrier loops and loop filters
# ------------------------------------------------------------------------------

def test_pll_jitter():
    cn0 = 10 ** 4.5
    degrees = 360.0 * theory.pll_jitter(45.0, 10.0, 0.001)
    assert close(degrees, 360 / (2 * np.pi) * np.sqrt(10.0 / cn0 * (1 + 1 / (2 * 0.001 * cn0))),
                 1e-12)
    assert 1.0 < degrees < 1.1
    assert theory.pll_jitter(45.0, 10.0, 0.02) < theory.pll_jitter(45.0, 10.0, 0.001)
    assert theory.fll_jitter(45.0, 2.0, 0.001, high_cn0=False) > \
        theory.fll_jitter(45.0, 2.0, 0.001)


def test_loop_noise_bandwidth():
    for order in (1, 2, 3):
        for bandwidth in (0.5, 2.0, 18.0):
            numerator, denominator = theory.closed_loop(order, bandwidth)
            measured = theory.noise_bandwidth(numerator, denominator)
            print(f"order {order} Bn {bandwidth:5.1f} Hz: closed loop {measured:.4f} Hz")
            assert close(measured, bandwidth, 0.01)
            assert np.all(np.real(np.roots(denominator)) < 0)


def test_gain_tables():
    omega = 10.0 / 0.7845
    assert np.allclose(theory.loop_gains(3, 10.0), (omega ** 3, 1.1 * omega ** 2, 2.4 * omega))
    assert np.allclose(theory.loop_gains(2, 5.3), (100.0, 14.14))
    assert np.allclose(theory.fll_gains(1, 2.0), (8.0,))
    try:
        theory.fll_gains(3, 1.0)
    except ValueError:
        pass
    else:
        raise AssertionError("third-order FLL accepted")



def test_loop_scales_cover_range():
    """No coefficient saturates or falls below 100 over the covered bandwidths."""
    smallest = {}
    largest_scale = {}
    for integration in np.geomspace(0.001, 0.02, 6):
        for pll in np.geomspace(2.0, 40.0, 6):
            for fll in np.geomspace(1.0, 20.0, 6):
                values = theory.carrier_coefficients(pll, fll, integration)
                for loop, names in (("pll", ("pll1", "pll2", "pll3")), ("fll", ("fll1", "fll2"))):
                    smallest[loop] = min([smallest.get(loop, 1 << 31)]
                                         + [abs(values[name]) for name in names])
                    largest_scale[loop] = max(largest_scale.get(loop, 0), values[f"{loop}_scale"])
        for dll in np.geomspace(0.05, 10.0, 8):
            for slope in np.concatenate((-np.geomspace(0.25, 200.0, 10),
                                         np.geomspace(0.25, 200.0, 10))):
                values = theory.code_coefficients(dll, integration, slope)
                smallest["dll"] = min(smallest.get("dll", 1 << 31),
                                      abs(values["dll1"]), abs(values["dll2"]))
                largest_scale["dll"] = max(largest_scale.get("dll", 0), values["dll_scale"])
    print(f"smallest coefficients {smallest}, largest scales {largest_scale}")
    assert min(smallest.values()) >= 100
    assert largest_scale == {"pll": 0, "fll": 0, "dll": 7}
    assert theory.scaled([3.0 * 2 ** 31])[1] == 2
    assert close(theory.early_late_slope((0, 6, -2), 3), -12.24, 0.01)


if __name__ == "__main__":
    tests = [value for key, value in sorted(globals().items())
             if key.startswith("test_") and callable(value)]
    for test in tests:
        test()
        print(f"pass {test.__name__}")
