# ==============================================================================
# acq_giove_boc.py : GIOVE-B L1-B BOC(1,1) acquisition at 45 dB-Hz and hand-over
# ==============================================================================

from dv.model import acq_handover as acq
from dv.model import chan_model as model
from dv.model import noise_scenarios as noisy

INTEGRATION = 4092 / acq.CHIP_RATE
WEIGHTS = (0, 7, 0)
EARLY = 3
VERY_EARLY = 8
JUMP_COUNT = 6

# A full half chip of code error is left to the bump-jump, so lock can take
# up to 280 ms from the start.
PLL_BANDWIDTH = 20.0
FLL_BANDWIDTH = 10.0
DLL_BANDWIDTH = 2.0

# Stimulus for the job, the start and 400 ms of tracking
SAMPLES = 13_000_000


def case():
    loop = model.LoopConfig(
        lock_shift=2, jump_count=JUMP_COUNT,
        carrier_lock_on=int(0.7 * 65536), carrier_lock_off=int(0.5 * 65536),
        **noisy.carrier_coefficients(PLL_BANDWIDTH, FLL_BANDWIDTH, INTEGRATION, 2),
        **noisy.code_coefficients(DLL_BANDWIDTH, INTEGRATION, WEIGHTS, EARLY))
    return acq.Case(code="l1b", boc=True, doppler=-7231.4, code_phase=2517.8,
                    carrier_phase=0.7, cn0=45.0, seed=9, bin_step=125.0, bins=5,
                    first_bin_offset=215.0, hypotheses=384, hypothesis_lead=150,
                    threshold=2.0, shift=2, tag=0x0B11, lock_ms=300, run_ms=400, loop=loop,
                    weights=WEIGHTS, early=EARLY, very_early=VERY_EARLY)
