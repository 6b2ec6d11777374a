# ==============================================================================
# hist_windows.py : histogram windows, restarts, stops and resets
# ==============================================================================

import numpy as np

from dv.model import hist_model as hist

# Code weights from -8 to 7, each band with its own shape and both extremes
BAND_WEIGHTS = (
    (3, 1, 1, 2, 4, 8, 14, 20, 20, 14, 8, 4, 2, 1, 1, 3),
    (6, 5, 4, 4, 3, 3, 2, 1, 1, 2, 3, 3, 4, 4, 5, 6),
)
SAMPLES = 12000
WINDOW = 300


def build(num_bands, generator):
    i_codes = np.array([hist.draw_codes(generator, BAND_WEIGHTS[band], SAMPLES)
                        for band in range(num_bands)])
    q_codes = np.array([hist.draw_codes(generator, BAND_WEIGHTS[band][::-1], SAMPLES)
                        for band in range(num_bands)])

    # Every level, extremes included, must occur in each band
    for band in range(num_bands):
        levels = hist.magnitude_level(np.concatenate((i_codes[band], q_codes[band])))
        if len(set(levels.tolist())) != hist.LEVELS:
            raise AssertionError(f"band {band} misses a level")
        if not (np.any(i_codes[band] == -8) and np.any(i_codes[band] == 7)):
            raise AssertionError(f"band {band} misses an extreme code")

    script = hist.Script(num_bands, (i_codes, q_codes))

    # Out of reset, with the histograms off
    script.check_all()
    script.samples(40)
    script.check_all()
    script.write(hist.IRQ_ENABLE, hist.IRQ_HIST_READY)
    script.irq(0)

    # First window, then back-to-back windows read between them
    script.write(hist.HIST_WINDOW, WINDOW)
    script.check_all()
    script.write(hist.HIST_CTRL, hist.ENABLE)
    script.check_all()
    script.samples(WINDOW // 2)
    script.check_all()
    script.samples(WINDOW - WINDOW // 2 - 1)
    script.check_all()
    script.samples(1)
    script.check_all()
    script.irq(1)
    script.clear_ready()
    script.irq(0)
    for _ in range(3):
        script.samples(WINDOW)
        script.check_all()

    # Three windows and a half without a pause
    script.samples(3 * WINDOW + WINDOW // 2)
    script.check_all()
    script.clear_ready()

    # A write in mid-window drops it, also one that leaves the value alone
    script.write(hist.HIST_WINDOW, 200)
    script.samples(199)
    script.check_all()
    script.samples(1)
    script.check_all()
    script.samples(120)
    script.write(hist.HIST_CTRL, hist.ENABLE)
    script.samples(150)
    script.check_all()
    script.samples(50)
    script.check_all()

    # A byte write of the length restarts the window as well
    script.samples(77)
    script.write(hist.HIST_WINDOW, 0xAB0096, strobes=0x1)
    script.check_all()
    script.samples(0x96)
    script.check_all()

    # A write just after the last tick of a window: the window is copied first
    script.clear_ready()
    script.samples(0x96)
    script.write(hist.HIST_WINDOW, 180)
    script.check_all()
    script.samples(180)
    script.check_all()

    # Writes that complete around the tick that ends a window, with the strobes
    # running: offset 1 puts that tick in the cycle with PREADY high
    script.clear_ready()
    for offset in (1, 0, 2, -1):
        script.samples(50 - script.model.position)
        script.timed_write(130, offset, hist.HIST_WINDOW, 180)
        script.check_all()
        script.clear_ready()

    # ENABLE cleared in mid-window: no copy, the last one stays
    script.clear_ready()
    script.samples(90)
    script.write(hist.HIST_CTRL, 0)
    script.check_all()
    script.samples(400)
    script.check_all()
    script.irq(0)

    # A length of zero stops the windows as well
    script.write(hist.HIST_CTRL, hist.ENABLE)
    script.samples(60)
    script.write(hist.HIST_WINDOW, 0)
    script.samples(300)
    script.check_all()

    # Windows of one sample, WINDOWS passing 255
    script.write(hist.HIST_WINDOW, 1)
    script.samples(1)
    script.check_all()
    script.samples(1)
    script.check_all()
    script.samples(270)
    script.check_all()
    script.clear_ready()

    # Reset in mid-window clears the counts and the copies
    script.write(hist.HIST_WINDOW, WINDOW)
    script.samples(WINDOW + 140)
    script.check_all()
    script.reset(5, hist.HIST_STATUS)
    script.check_all()
    script.samples(100)
    script.check_all()

    # A read of a count in the first cycle after a second reset, then a new window
    script.write(hist.HIST_WINDOW, WINDOW)
    script.write(hist.HIST_CTRL, hist.ENABLE)
    script.samples(WINDOW)
    script.check_all()
    script.samples(25)
    script.reset(3, hist.hist_count(0, 0))
    script.check_all()
    script.write(hist.HIST_CTRL, hist.ENABLE)
    script.write(hist.HIST_WINDOW, 250)
    script.samples(250)
    script.check_all()

    if script.next > SAMPLES:
        raise AssertionError(f"the script needs {script.next} samples")
    return script
