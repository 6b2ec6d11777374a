# ==============================================================================
# memory_wrap_short.py : 24 short memory codes, twenty wraps an integration
# ==============================================================================

from pathlib import Path

from dv.model import scenario as sc

wrap = sc.load_case(str(Path(__file__).with_name("memory_wrap.py")))

# Nine words a code, the last holding one, two or three chips. Twenty epochs of
# 513 chips are the shortest integration the commit check admits at 10.23 Mcps.
LENGTHS = (513, 514, 515)
EPOCHS = 20
WORDS = 9


def build(num_bands):
    return wrap.build_case(num_bands, lengths=LENGTHS, epochs=EPOCHS, words=WORDS,
                           integrations=8, seed=9)
