#!/usr/bin/env python3
"""Lists the RTL lines a one-line mutant may be drawn from, split into control and datapath."""
import re
import sys
from pathlib import Path

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" & ", " | "),
    (" | ", " & "),
    (" < ", " <= "),
    (" > ", " >= "),
    (" >= ", " > "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("'1", "'0"),
    ("'0", "'1"),
    ("!", ""),
    ("~", ""),
]

CONTROL = re.compile(
    r"\b(if|case|state\w*|\w*valid\w*|\w*ready\w*|\w*req\w*|\w*ack\w*|\w*fence\w*|"
    r"\w*win\w*|\w*live\w*|\w*busy\w*|\w*done\w*|\w*start\w*|\w*grant\w*|\w*timeout\w*)\b")
SKIP = re.compile(
    r"^\s*(//|`|input|output|parameter|localparam|typedef|import|module|endmodule|logic\b|"
    r"genvar|assert|cover|\.|\)|function|endfunction|task)")

UNIT_GLOBS = ["coc_regs*.sv", "coc_sched*.sv", "coc_dfi*.sv", "coc_seq*.sv",
              "coc_cmp*.sv", "coc_eye*.sv", "coc_track*.sv", "coc_dly*.sv"]


def mutate(text):
    code = text.split("//")[0]
    for old, new in OPERATORS:
        if old == "!" and "!=" in code:
            continue
        if old in code:
            idx = text.index(old)
            return old, new, text[:idx] + new + text[idx + len(old):]
    return None


def main():
    rtl = Path(sys.argv[1])
    kind = sys.argv[2]
    for pattern in UNIT_GLOBS:
        for path in sorted(rtl.glob(pattern)):
            in_assert = False
            for number, line in enumerate(path.read_text().splitlines(), 1):
                if "COC_ASSERT" in line or "COC_COVER" in line:
                    in_assert = not line.rstrip().endswith(")")
                    continue
                if in_assert:
                    in_assert = not line.rstrip().endswith(")")
                    continue
                if SKIP.match(line) or not line.strip():
                    continue
                if mutate(line) is None:
                    continue
                is_control = bool(CONTROL.search(line.split("//")[0]))
                if (kind == "control") == is_control:
                    print(f"{path.name}:{number}")


if __name__ == "__main__":
    main()
