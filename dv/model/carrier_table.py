# ==============================================================================
# carrier_table.py : writes the quarter-wave carrier table module
# ==============================================================================

import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
if sys.path and Path(sys.path[0] or ".").resolve() == ROOT / "dv" / "model":
    sys.path[0] = str(ROOT)

from dv.model import chan_model as model

TARGET = ROOT / "rtl" / "corr" / "dwk_corr_cos.sv"
ENTRIES = model.CARRIER_BINS // 4
INDEX_W = (ENTRIES - 1).bit_length()
VALUE_W = model.CARRIER_AMPLITUDE.bit_length()
RULE = "// " + "=" * 77


def text():
    lines = [
        RULE,
        "// dwk_corr_cos.sv : quarter-wave carrier table, generated",
        RULE,
        "",
        "// Written by dv/model/carrier_table.py from the table of the bit-true",
        "// model. Edit the model and run the script again instead of this file.",
        "",
        "module dwk_corr_cos (",
        f"    input  logic [{INDEX_W - 1}:0] index,",
        f"    output logic [{VALUE_W - 1}:0] value",
        ");",
        "",
        "  always_comb begin",
        "    case (index)",
    ]
    for index in range(ENTRIES):
        value = int(model.COS[index])
        assert 0 <= value < (1 << VALUE_W)
        lines.append(f"      {INDEX_W}'d{index}: value = {VALUE_W}'d{value};")
    lines += [
        f"      default: value = {VALUE_W}'d0;",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def main():
    target = Path(sys.argv[1]) if len(sys.argv) > 1 else TARGET
    target.write_text(text())
    return 0


if __name__ == "__main__":
    sys.exit(main())
