# ==============================================================================
# memory_wrap_scrub.py : 24 generators wrapping together beside the scrubber
# ==============================================================================

from pathlib import Path

from dv.model import scenario as sc

wrap = sc.load_case(str(Path(__file__).with_name("memory_wrap.py")))


# L mod 64 = 1 on every generator, and the scrubber asking for the memory in
# every cycle that the generators leave free
def build(num_bands):
    return wrap.build_case(num_bands, lengths=(10177,), seed=1, scrub=1)
