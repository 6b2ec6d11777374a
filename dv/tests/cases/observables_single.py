# ==============================================================================
# observables_single.py : one satellite per band, cross-correlation control
# ==============================================================================

import numpy as np

from dv.tests.cases import observables_signal as signal

# ------------------------------------------------------------------------------
# Plan
# ------------------------------------------------------------------------------
# Channel 3 of each band alone, with its signal, loops and time plan unchanged.
# The satellite carries the amplitude of the twelve of the full case together,
# so the front-end codes span the same levels. Its errors against the signal
# truth, set beside those of the same channel in the full case, give the share
# of the cross-correlation of the other satellites.

CHANNEL = 3


def build(num_bands):
    channels = tuple((CHANNEL,) for _ in range(num_bands))
    return signal.build(num_bands, channels=channels,
                        amplitude=signal.AMPLITUDE * np.sqrt(12.0),
                        code_epoch_channel=(0, CHANNEL))
