# ==============================================================================
# observables_signal.py : latched phases of every channel against the signal
# ==============================================================================

from dataclasses import replace

import numpy as np

from dv.model import chan_model as model
from dv.model import front_end as fe
from dv.model import noise_scenarios as noisy
from dv.model import observables as obs
from dv.model import scenario as sc
from dv.model import signal as stimulus

# ------------------------------------------------------------------------------
# Signals
# ------------------------------------------------------------------------------
# Band 0 carries 1,023-chip Gold codes at 1.023 Mcps on L1, band 1 the
# 10,230-chip E5a codes at 10.23 Mcps on L5. Each satellite has a data code on
# the in-phase and a pilot on the quadrature carrier, both BPSK with secondary
# codes, and every code is another start state of register 2.
#
# The front end of each band is a linear-phase low-pass filter applied before
# sampling (dv/model/front_end.py): a Hann-windowed sinc with one-sided cutoff
# of 2.5 MHz over 48 samples on band 0 (delay 24 samples, 782 ns) and 12 MHz
# over 12 samples on band 1 (delay 6 samples, 196 ns). The truth of a channel
# is the signal model at the epoch sample minus the filter delay.

FRONT_ENDS = (fe.Filter(cutoff=2.5e6, span=48), fe.Filter(cutoff=12.0e6, span=12))
BANDS = (stimulus.BANDS["e1"], stimulus.BANDS["e5a"])
CODES = (("gps_ca_1", "gps_ca_1"), ("e5aq", "e5ai"))
SECONDARY = ((25, 10), (100, 20))

# Doppler at sample 0 in Hz and rate in Hz/s. Band 0 channel 6 crosses zero
# Doppler 81 ms into the run, among the periodic epochs.
DOPPLERS = (
    (-44100.0, -36300.0, -28900.0, -21700.0, -14200.0, -6900.0, -8.1, 7300.0,
     14800.0, 22100.0, 30300.0, 44600.0),
    (-42700.0, -35100.0, -27400.0, -19900.0, -11300.0, -3100.0, 2900.0, 10400.0,
     18700.0, 26500.0, 34900.0, 41800.0),
)
RATES = (
    (60.0, -40.0, 100.0, -100.0, 20.0, -70.0, 100.0, 50.0, -20.0, 90.0, -60.0, -100.0),
    (-30.0, 80.0, -90.0, 40.0, 10.0, -50.0, 70.0, -80.0, 30.0, -10.0, 100.0, -100.0),
)

# Each component is 1.2 levels, so the twelve satellites of a band sum to about
# 4 levels rms on I and Q
AMPLITUDE = 1.2

# ------------------------------------------------------------------------------
# Channels and loops
# ------------------------------------------------------------------------------
# One code period per integration (1 ms) on both bands. The channels start
# with a carrier phase error of 0.02 cycle, 2 Hz of frequency error and a
# code error of 0.0003 chip, and close every loop at the start.
#
# The carrier loop pulls in wide and then tracks narrow, as a receiver on a
# LEO bus runs it for carrier phase. For pull-in, the third-order PLL has gains
# of 0.2, 0.02 and 0.0008 per update on its phase, frequency and rate states,
# which place every closed-loop pole within 0.91 with the update delay (about
# 145 Hz noise bandwidth), so the rate state settles on the 100 Hz/s of LEO
# dynamics within about 40 ms. From TRACK_AT an update commit sets the
# tracking loop, a third-order PLL of 15 Hz without FLL assist, designed as in
# the datapath specification. A third-order loop follows a constant Doppler
# rate without a steady-state error, and 15 Hz keeps the jitter at 45 dB-Hz
# near 0.003 cycle while passing less of the cross-correlation of the other
# satellites, which is spread over their Doppler differences. Its slowest
# poles decay in about 0.35 s, so the tracking loop is still settling from
# the hand-over during the epochs.
#
# The DLLs run at 0.4 Hz and 0.3 Hz with carrier aiding and a DLL_SCALE of 0
# throughout. A wider code loop passes more of the cross-correlation of the
# other satellites, which at 2 Hz moves band 0 up to 0.003 chip.

INTEGRATION = 1e-3
EARLY = (4, 2)
VERY_EARLY = (8, 4)
PLL_GAIN = 0.2
TRACK_BANDWIDTH = 15.0
DLL_BANDWIDTHS = (0.4, 0.3)
PHASE_ERROR = 0.02
FREQUENCY_ERROR = 2.0
CODE_ERROR = 0.0003

# ------------------------------------------------------------------------------
# Time plan
# ------------------------------------------------------------------------------
# The last channel starts by sample 50,000. The tracking loops are committed
# from 45 ms, and the periodic epochs begin 75 ms after the last start.

PERIOD = 30690
FIRST_START = 9000
START_STEP = 460
STAGING = 41
TRACK_AT = 45 * PERIOD
FIRST_EPOCH = 50000 + 75 * PERIOD
EPOCH_STEP = PERIOD + 1234
EPOCH_COUNT = 12


def carrier_coefficients(gain):
    """Third-order PLL from its phase gain per update, the other gains in fixed ratio."""
    scale = sc.STATE_SCALE / INTEGRATION
    return dict(pll1=int(round(gain * scale)), pll2=int(round(0.5 * gain ** 2 * scale)),
                pll3=int(round(0.1 * gain ** 3 * scale)))


def loop_config(band, carrier=None):
    """Pull-in loop of a band, or the given carrier coefficients with its DLL."""
    if carrier is None:
        carrier = carrier_coefficients(PLL_GAIN)
    return model.LoopConfig(
        lock_shift=3, carrier_lock_on=int(0.7 * 65536), carrier_lock_off=int(0.5 * 65536),
        code_lock_on=2000, code_lock_off=1000, **carrier,
        **noisy.code_coefficients(DLL_BANDWIDTHS[band], INTEGRATION, (1, 0, 0), EARLY[band]))


def tracking(config):
    carrier = noisy.carrier_coefficients(TRACK_BANDWIDTH, 0.0, INTEGRATION)
    return replace(config, loop=replace(config.loop, **carrier))


def quiet_partner(name, pilot, states):
    """A data code whose cross-correlation with the pilot is at most 1/64 of a period
    at lags -1, 0 and +1, because it leaks into the pilot prompt in quadrature."""
    signs = 1 - 2 * pilot.chips.astype(np.int64)
    for state in states:
        data = sc.variant(name, state)
        other = 1 - 2 * data.chips.astype(np.int64)
        if all(abs(int(np.dot(signs, np.roll(other, lag)))) * 64 <= len(signs)
               for lag in (-1, 0, 1)):
            return data
    raise AssertionError("no quiet data code")


def band_plan(band, dopplers=DOPPLERS, rates=RATES):
    rng = np.random.default_rng(100 + band)
    setting = BANDS[band]
    pilot_name, data_name = CODES[band]
    stages = 10 if band == 0 else 14
    states = iter(rng.permutation(np.arange(1, 1 << stages)).tolist())
    plan = []
    for channel in range(model.CHANNELS):
        pilot = sc.variant(pilot_name, next(states))
        data = quiet_partner(data_name, pilot, states)
        signal = obs.satellite(
            pilot, data, obs.secondary_bits(SECONDARY[band][0], 10 * band + channel),
            obs.secondary_bits(SECONDARY[band][1], 50 + 10 * band + channel),
            setting["carrier"], setting["chip_rate"], dopplers[band][channel],
            rates[band][channel], code_phase=float(rng.uniform(0, 200000)),
            carrier_phase=float(rng.uniform(0, 1)))
        earliest = FIRST_START + (band * model.CHANNELS + channel) * START_STEP
        sign = 1.0 if channel % 2 == 0 else -1.0
        plan.append(obs.observed(
            band, channel, signal, FRONT_ENDS[band], earliest, pilot, data,
            loop_config(band), EARLY[band], VERY_EARLY[band], code_offset=sign * CODE_ERROR,
            phase_error=sign * PHASE_ERROR, frequency_error=sign * FREQUENCY_ERROR))
    return plan


def track(scenario, plan, time):
    """Commits the tracking loop to every channel, each at the next boundary it
    can reach, and keeps the commit time with the channel for the float model."""
    remaining = list(plan)
    while remaining:
        candidates = []
        for entry in remaining:
            channel = scenario.channel(entry.band, entry.channel)
            channel.advance(time)
            boundary = channel.next_boundary()
            if boundary - time >= STAGING + scenario.slack + 20:
                candidates.append((boundary, entry.band, entry.channel, entry))
        if not candidates:
            time += START_STEP
            continue
        boundary, _, _, entry = min(candidates, key=lambda item: item[:3])
        config = tracking(entry.config)
        scenario.commit(time, entry.band, entry.channel, model.UPDATE, config)
        scenario.wait_commit(boundary + 450, entry.band)
        entry.updates.append((time + STAGING + scenario.slack, config))
        remaining.remove(entry)
        time = boundary + 451
    return time


def build(num_bands, channels=None, amplitude=AMPLITUDE, dopplers=DOPPLERS, rates=RATES,
          track_at=TRACK_AT, first_epoch=FIRST_EPOCH, epoch_step=EPOCH_STEP,
          epoch_count=EPOCH_COUNT, code_epoch_channel=(0, 6)):
    """The observed channels, all twelve of each band unless listed per band."""
    plan = [entry for band in range(num_bands) for entry in band_plan(band, dopplers, rates)
            if channels is None or entry.channel in channels[band]]
    end = first_epoch + epoch_count * epoch_step + 6 * PERIOD
    samples = []
    for band in range(num_bands):
        satellites = [entry.satellite for entry in plan if entry.band == band]
        samples.append(fe.codes(satellites, FRONT_ENDS[band], end + 1000, amplitude))
    scenario = sc.Scenario(num_bands, samples)

    # Starts, one commit after the other
    time = 100
    for entry in plan:
        time, _ = scenario.commit(time, entry.band, entry.channel, model.START, entry.config)
        scenario.wait_commit(time + 450, entry.band)
        time += 452
        if time + 500 > entry.config.start:
            raise AssertionError(f"commit of band {entry.band} channel {entry.channel} "
                                 f"overruns its start")

    # Periodic epochs, each read after its collection, and the tracking loops
    # after the pull-in. Epochs that meet the hand-over wait in the FIFO.
    words = 3 + 5 * model.CHANNELS * num_bands
    time = scenario.arm_epoch(time + 10, first_epoch, epoch_step, epoch_count)
    tracked = False
    for index in range(epoch_count):
        epoch = first_epoch + index * epoch_step
        if not tracked and epoch + 150 >= track_at:
            time = track(scenario, plan, max(time, track_at))
            tracked = True
        time = scenario.read_epoch(max(epoch + 150, time), epoch,
                                   level=None if index else words)
    if not tracked:
        time = track(scenario, plan, max(time, track_at))
    time = scenario.stop_epochs(time + 10)

    # One epoch on a code epoch of a chosen channel
    band, index = code_epoch_channel
    state = scenario.channel(band, index)
    state.advance(time + 1000)
    boundary = state.next_boundary()
    scenario.arm_epoch(time + 10, boundary)
    time = scenario.read_epoch(boundary + 200, boundary, level=words)
    record = scenario.block.latch_records(boundary)[band * model.CHANNELS + index]
    if record[1] & 0x3FFF or (record[0] >> 4) & 3 != model.RUN:
        raise AssertionError("the code epoch is not latched as chip 0")

    scenario.end(max(end, time + 2000))
    scenario.observed = plan
    return scenario
