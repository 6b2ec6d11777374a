# ==============================================================================
# acq_gold.py : Gold BPSK acquisition at 45 dB-Hz and its hand-over
# ==============================================================================

from dv.model import acq_handover as acq
from dv.model import chan_model as model
from dv.model import noise_scenarios as noisy

INTEGRATION = 1023 / acq.CHIP_RATE
WEIGHTS = (7, 0, 0)
EARLY = 8

# A second-order PLL with a first-order FLL pulls in from a full bin (125 Hz)
# within 90 ms at 1 ms integration. The DLL coefficients of a BPSK replica at
# half a chip fit their 32 bits up to about 0.7 Hz.
PLL_BANDWIDTH = 35.0
FLL_BANDWIDTH = 8.0
DLL_BANDWIDTH = 0.6

# Stimulus for the job, the start and 250 ms of tracking
SAMPLES = 8_000_000


def case():
    loop = model.LoopConfig(
        lock_shift=3,
        carrier_lock_on=int(0.7 * 65536), carrier_lock_off=int(0.5 * 65536),
        **noisy.carrier_coefficients(PLL_BANDWIDTH, FLL_BANDWIDTH, INTEGRATION, 2),
        **noisy.code_coefficients(DLL_BANDWIDTH, INTEGRATION, WEIGHTS, EARLY))
    return acq.Case(code="gps_ca_1", boc=False, doppler=2345.6, code_phase=377.3,
                    carrier_phase=0.3, cn0=45.0, seed=5, bin_step=125.0, bins=5,
                    first_bin_offset=290.0, hypotheses=512, hypothesis_lead=211,
                    threshold=2.0, shift=2, tag=0x5A3, lock_ms=150, run_ms=250, loop=loop,
                    weights=WEIGHTS, early=EARLY, very_early=16)
