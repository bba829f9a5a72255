#!/usr/bin/env bash
# Draws new mutant lines with shuf and appends them to the table; existing rows stay
set -euo pipefail
cd "$(dirname "$0")/../.."
control="${1:-15}"
datapath="${2:-15}"
table=dv/mutants/mutants.tsv
next=$(grep -o '^M[0-9]*' "$table" | tr -d M | sed 's/^0*//' | sort -n | tail -1)
next=${next:-0}

draw() {
  local pool
  pool=$(mktemp)
  python3 dv/mutants/candidates.py rtl "$1" > "$pool"
  shuf -n "$2" "$pool" | while IFS=: read -r file line; do
    next=$((next + 1))
    python3 - "$file" "$line" "$1" "$next" <<'PY'
import sys
sys.path.insert(0, "dv/mutants")
from candidates import mutate
name, line, kind, number = sys.argv[1], int(sys.argv[2]), sys.argv[3], int(sys.argv[4])
text = open("rtl/" + name).read().splitlines()[line - 1]
_, _, mutated = mutate(text)
print("\t".join([f"M{number:02d}", name, str(line), kind, text.strip(), mutated.strip(),
                 "top_default +test=rd_center +seed=1", "yes"]))
PY
  done
  rm -f "$pool"
}

draw control "$control" >> "$table"
next=$((next + control))
draw datapath "$datapath" >> "$table"
echo "appended rows; set each new row's catching test by hand before any run"
