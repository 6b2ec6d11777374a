# ==============================================================================
# loop_theory.py : tracking loop jitter and loop filter constants
# ==============================================================================
# Sources are Kaplan and Hegarty, "Understanding GPS: Principles and
# Applications", 2nd edition: section 5.6.1 (PLL thermal noise), section 5.6.2
# (FLL thermal noise), section 5.6.3 (DLL thermal noise, general expression and
# its BPSK approximation) and the loop filter table of chapter 5.

import numpy as np
from scipy import integrate

# ------------------------------------------------------------------------------
# Chip shapes
# ------------------------------------------------------------------------------
# A chip is described by 12 equal segments, enough for BPSK, BOC(1,1), BOC(6,1)
# and any weighted sum w0 + w1 BOC(1,1) + w6 BOC(6,1).

SEGMENTS = 12

MODULATIONS = {
    "bpsk":  (1.0, 0.0, 0.0),
    "boc11": (0.0, 1.0, 0.0),
    "boc61": (0.0, 0.0, 1.0),
}


def chip_levels(modulation):
    weights = MODULATIONS.get(modulation, modulation)
    w0, w1, w6 = weights
    segment = np.arange(SEGMENTS)
    boc11 = np.where(segment < SEGMENTS // 2, 1.0, -1.0)
    boc61 = np.where(segment % 2 == 0, 1.0, -1.0)
    return w0 + w1 * boc11 + w6 * boc61


def autocorrelation(modulation, offset):
    """Normalized code autocorrelation at offsets in chips (random code)."""
    levels = chip_levels(modulation)
    power = np.mean(levels ** 2)
    lags = np.arange(-SEGMENTS, SEGMENTS + 1)
    values = np.array([np.dot(levels[max(0, -lag):SEGMENTS - max(0, lag)],
                              levels[max(0, lag):SEGMENTS - max(0, -lag)])
                       for lag in lags]) / (SEGMENTS * power)
    return np.interp(np.asarray(offset, dtype=float) * SEGMENTS, lags, values,
                     left=0.0, right=0.0)


def spectrum(modulation, frequency):
    """Power spectral density with unit area, frequency in units of chip rate."""
    levels = chip_levels(modulation)
    frequency = np.asarray(frequency, dtype=float)
    width = 1.0 / SEGMENTS
    centres = (np.arange(SEGMENTS) + 0.5) * width
    phases = np.exp(-2j * np.pi * np.multiply.outer(frequency, centres))
    pulse = width * np.sinc(frequency * width) * (phases @ levels)
    return np.abs(pulse) ** 2 / np.mean(levels ** 2)


# ------------------------------------------------------------------------------
# DLL thermal noise
# ------------------------------------------------------------------------------
# Early-to-late spacing D is in chips. The normalized envelope discriminator
# (|E| - |L|) / (|E| + |L|) is evaluated with the noncoherent early-minus-late
# power expression, as both have the same jitter once the early and late
# signal-to-noise ratio T C/N0 R(D/2)^2 is well above one.
#
# The sample rate is a whole multiple of both chip rates, so at low code
# Doppler the point-sampled discriminator also has a bias that follows the
# sample phase of the chip edges (up to about 0.02 chip on E1 and 0.16 chip on
# E5a at D = 1/2). The formulas leave it out. At three samples per chip the
# thermal jitter also comes out about 10 % above them.
#
# The stimulus of signal.py has no front-end filter, so the infinite-bandwidth
# form applies to it. With bandwidth None that limit is taken from the
# autocorrelation R, giving
#   sigma^2 = Bn (1 - R(D)) / (2 C/N0 R'(D/2)^2)
#             x [1 + (1 + R(D)) / (2 T C/N0 R(D/2)^2)]        (chips^2)
# which is Bn D / (2 C/N0) [1 + 2 / (T C/N0 (2 - D))] for BPSK and one third
# of that, with 2 - 3D in the squaring loss, for BOC(1,1) at D up to 1/2.

def linear(cn0_dbhz):
    return 10.0 ** (cn0_dbhz / 10.0)


def squaring_loss_closed(modulation, spacing, cn0, integration):
    correlation_d = autocorrelation(modulation, spacing)
    correlation_half = autocorrelation(modulation, spacing / 2)
    return 1.0 + (1.0 + correlation_d) / (2.0 * integration * cn0
                                          * correlation_half ** 2)


def dll_jitter(cn0_dbhz, bandwidth_loop, integration, spacing,
               modulation="bpsk", coherent=False, bandwidth=None,
               chip_rate=1.023e6):
    """One-sigma code jitter in chips. bandwidth is the two-sided front-end width in Hz."""
    cn0 = linear(cn0_dbhz)
    if bandwidth is None:
        step = 1e-6
        slope = (autocorrelation(modulation, spacing / 2 + step)
                 - autocorrelation(modulation, spacing / 2 - step)) / (2 * step)
        variance = (bandwidth_loop * (1.0 - autocorrelation(modulation, spacing))
                    / (2.0 * cn0 * slope ** 2))
        if not coherent:
            variance *= squaring_loss_closed(modulation, spacing, cn0, integration)
        return float(np.sqrt(variance))

    edge = 0.5 * bandwidth / chip_rate
    lobes = np.arange(1, int(np.ceil(edge)))
    options = {"limit": 2000, "points": lobes[lobes < edge]}

    def band_integral(function):
        # every integrand is even in frequency
        return 2.0 * integrate.quad(function, 0.0, edge, **options)[0]

    sine_power = band_integral(
        lambda f: spectrum(modulation, f) * np.sin(np.pi * f * spacing) ** 2)
    slope = band_integral(
        lambda f: f * spectrum(modulation, f) * np.sin(np.pi * f * spacing))
    variance = bandwidth_loop * sine_power / ((2 * np.pi) ** 2 * cn0 * slope ** 2)
    if not coherent:
        cosine_power = band_integral(
            lambda f: spectrum(modulation, f) * np.cos(np.pi * f * spacing) ** 2)
        cosine = band_integral(
            lambda f: spectrum(modulation, f) * np.cos(np.pi * f * spacing))
        variance *= 1.0 + cosine_power / (integration * cn0 * cosine ** 2)
    return float(np.sqrt(variance))


def dll_jitter_bpsk(cn0_dbhz, bandwidth_loop, integration, spacing):
    """Noncoherent early-minus-late power, BPSK, wide front end (chips)."""
    cn0 = linear(cn0_dbhz)
    return float(np.sqrt(bandwidth_loop * spacing / (2.0 * cn0)
                         * (1.0 + 2.0 / (integration * cn0 * (2.0 - spacing)))))


def discriminator_jitter_monte_carlo(cn0_dbhz, bandwidth_loop, integration,
                                     spacing, modulation="bpsk", trials=200000,
                                     seed=1):
    """Jitter of the normalized envelope discriminator from simulated correlators.

    Early and late sit at -D/2 and +D/2. Their noise is correlated by R(D), and
    the loop passes 2 Bn T of the discriminator variance per update.
    """
    cn0 = linear(cn0_dbhz)
    generator = np.random.default_rng(seed)
    amplitude = np.sqrt(cn0 * integration) * autocorrelation(modulation, spacing / 2)
    correlation_d = autocorrelation(modulation, spacing)
    first = (generator.standard_normal(trials)
             + 1j * generator.standard_normal(trials)) * np.sqrt(0.5)
    second = (generator.standard_normal(trials)
              + 1j * generator.standard_normal(trials)) * np.sqrt(0.5)
    early = amplitude + first
    late = amplitude + correlation_d * first + np.sqrt(1 - correlation_d ** 2) * second
    output = (np.abs(early) - np.abs(late)) / (np.abs(early) + np.abs(late))

    step = 1e-4
    gain = (autocorrelation(modulation, spacing / 2 + step)
            - autocorrelation(modulation, spacing / 2 - step)) / (2 * step)
    gain = -gain / autocorrelation(modulation, spacing / 2)
    return float(np.sqrt(2.0 * bandwidth_loop * integration * np.var(output)) / gain)


# ------------------------------------------------------------------------------
# Carrier loops
# ------------------------------------------------------------------------------

def pll_jitter(cn0_dbhz, bandwidth_loop, integration):
    """Thermal one-sigma phase jitter in cycles (PLL or Costas)."""
    cn0 = linear(cn0_dbhz)
    return float(np.sqrt(bandwidth_loop / cn0 * (1.0 + 1.0 / (2.0 * integration * cn0)))
                 / (2.0 * np.pi))


def fll_jitter(cn0_dbhz, bandwidth_loop, integration, high_cn0=True):
    """Thermal one-sigma frequency jitter in Hz."""
    cn0 = linear(cn0_dbhz)
    factor = 1.0 if high_cn0 else 2.0
    return float(np.sqrt(4.0 * factor * bandwidth_loop / cn0
                         * (1.0 + 1.0 / (integration * cn0)))
                 / (2.0 * np.pi * integration))


# ------------------------------------------------------------------------------
# Loop filter constants
# ------------------------------------------------------------------------------
# Each order has its ratio of noise bandwidth to natural frequency and its
# damping constants. Gains act on the discriminator output and are listed with
# the highest power of the natural frequency first.

LOOP_TABLE = {
    1: (0.25,   None,  None),
    2: (0.53,   1.414, None),
    3: (0.7845, 1.1,   2.4),
}


def natural_frequency(order, bandwidth_loop):
    return bandwidth_loop / LOOP_TABLE[order][0]


def loop_gains(order, bandwidth_loop):
    """PLL or DLL of order 1 to 3, in rad/s powers."""
    omega = natural_frequency(order, bandwidth_loop)
    _, a, b = LOOP_TABLE[order]
    if order == 1:
        return (omega,)
    if order == 2:
        return (omega ** 2, a * omega)
    return (omega ** 3, a * omega ** 2, b * omega)


def fll_gains(order, bandwidth_loop):
    """FLL of order 1 or 2, assisting a PLL one order higher."""
    if order not in (1, 2):
        raise ValueError("FLL order is 1 or 2")
    return loop_gains(order, bandwidth_loop)


def closed_loop(order, bandwidth_loop):
    """Numerator and denominator of the continuous closed-loop transfer function."""
    gains = loop_gains(order, bandwidth_loop)
    numerator = list(reversed(gains))
    denominator = [1.0] + numerator
    return numerator, denominator


def noise_bandwidth(numerator, denominator):
    """One-sided noise bandwidth in Hz of H(s) = numerator / denominator."""
    def power(frequency):
        s = 2j * np.pi * frequency
        return abs(np.polyval(numerator, s) / np.polyval(denominator, s)) ** 2
    return integrate.quad(power, 0.0, np.inf, limit=500)[0]


# ------------------------------------------------------------------------------
# Register coefficients and loop scales
# ------------------------------------------------------------------------------
# The datapath applies T(C, e) = (C e) >>> (24 - s) once per update of length
# T, with the states in 2^-16 of an NCO word, the phase and frequency errors in
# 2^-24 cycle and the code error in 2^-16. A coefficient C0 for scale 0 is
# then
#
#   PLL1 = 2.4 w S         PLL2 = 1.1 w^2 T S     PLL3 = w^3 T^2 S
#   FLL1 = 1.414 w_f S     FLL2 = w_f^2 T S
#   DLL1 = 1.414 w_d D/G   DLL2 = w_d^2 T D/G
#
# with S = 2^48 / fs, D = 2^56 / fs and G the slope per chip of the normalized
# early-minus-late output, R'(d) / R(d) at the early spacing d. Each loop is
# programmed as round(C0 / 2^s) with the smallest s that keeps all of its
# coefficients within 32 bits.

SAMPLE_RATE = 30.69e6
STATE_UNIT = 2.0 ** 48 / SAMPLE_RATE
CODE_UNIT = 2.0 ** 56 / SAMPLE_RATE
COEFFICIENT_LIMIT = 2 ** 31
SCALE_LIMIT = 15


def early_late_slope(modulation, early):
    """Slope per chip of (|E| - |L|) / (|E| + |L|) at zero error, E and L at -+early/16."""
    spacing = early / 16.0
    step = 1e-6
    value = autocorrelation(modulation, spacing)
    slope = (autocorrelation(modulation, spacing + step)
             - autocorrelation(modulation, spacing - step)) / (2 * step)
    return float(slope / value)


def scaled(values):
    """Coefficients of one loop and their scale: the smallest that fits 32 bits."""
    for scale in range(SCALE_LIMIT + 1):
        coefficients = [int(round(value / 2 ** scale)) for value in values]
        if all(-COEFFICIENT_LIMIT <= value < COEFFICIENT_LIMIT for value in coefficients):
            return coefficients, scale
    raise ValueError("loop coefficients beyond the largest scale")


def carrier_coefficients(pll_bandwidth, fll_bandwidth, integration, order=3):
    """PLL of order 2 or 3, FLL assist one order lower (0 Hz for none), with scales."""
    gains = loop_gains(order, pll_bandwidth)
    if order == 2:
        gains = (0.0,) + gains
    cube, square, linear = gains
    (pll1, pll2, pll3), pll_scale = scaled((linear * STATE_UNIT,
                                            square * integration * STATE_UNIT,
                                            cube * integration ** 2 * STATE_UNIT))
    result = dict(pll1=pll1, pll2=pll2, pll3=pll3, pll_scale=pll_scale,
                  fll1=0, fll2=0, fll_scale=0)
    if fll_bandwidth:
        gains = fll_gains(order - 1, fll_bandwidth)
        if order == 2:
            gains = (0.0,) + gains
        square, linear = gains
        (fll1, fll2), fll_scale = scaled((linear * STATE_UNIT, square * integration * STATE_UNIT))
        result.update(fll1=fll1, fll2=fll2, fll_scale=fll_scale)
    return result


def code_coefficients(dll_bandwidth, integration, slope):
    """Second-order DLL for an early-minus-late slope per chip, with its scale."""
    square, linear = loop_gains(2, dll_bandwidth)
    (dll1, dll2), dll_scale = scaled((linear * CODE_UNIT / slope,
                                      square * integration * CODE_UNIT / slope))
    return dict(dll1=dll1, dll2=dll2, dll_scale=dll_scale)
