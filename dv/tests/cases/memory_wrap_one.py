# ==============================================================================
# memory_wrap_one.py : 24 generators of L mod 64 = 1 wrapping together
# ==============================================================================

from pathlib import Path

from dv.model import scenario as sc

wrap = sc.load_case(str(Path(__file__).with_name("memory_wrap.py")))


def build(num_bands):
    return wrap.build_case(num_bands, lengths=(10177,), seed=8)
