# ==============================================================================
# observables_doppler_zero.py : a channel held at zero carrier Doppler
# ==============================================================================

from dv.tests.cases import observables_signal as signal

# ------------------------------------------------------------------------------
# Plan
# ------------------------------------------------------------------------------
# Band 0 channel 6 starts at +1.9 Hz and falls at 30 Hz/s, so its carrier
# Doppler stays within 2 Hz of zero for the first 127 ms and crosses zero at
# 63 ms. The other satellites of the band keep their Dopplers. Epochs every
# 5 ms from 20 ms to 125 ms compare every channel with the floating-point
# model through the pull-in, the hand-over to the tracking loop and the hold.

DOPPLER = 1.9
RATE = -30.0
FIRST_EPOCH = 20 * signal.PERIOD + 777
EPOCH_STEP = 5 * signal.PERIOD + 1234
EPOCH_COUNT = 22


def build(num_bands):
    if num_bands != 1:
        raise ValueError("the zero-Doppler case runs on build S")
    dopplers = (tuple(DOPPLER if channel == 6 else value
                      for channel, value in enumerate(signal.DOPPLERS[0])),)
    rates = (tuple(RATE if channel == 6 else value
                   for channel, value in enumerate(signal.RATES[0])),)
    return signal.build(num_bands, dopplers=dopplers, rates=rates, first_epoch=FIRST_EPOCH,
                        epoch_step=EPOCH_STEP, epoch_count=EPOCH_COUNT)
