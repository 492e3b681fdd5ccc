#!/usr/bin/env bash
# Draws one-line RTL faults into dv/mutants/mutants.tsv: dv/mutants/draw.sh [COUNT [CONTROL]]
set -euo pipefail

# The first draw writes the table. A later draw only adds rows, on lines that no
# row names yet, with ids that carry on from the last one. shuf reads a fixed
# random source, so the same tree gives the same rows.

count=${1:-30}
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
random_source=rtl/common/hyd_pkg.sv
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

for tool in shuf python3 cksum; do
  command -v "$tool" > /dev/null || { echo "draw.sh: $tool is not installed"; exit 1; }
done
[ -f "$random_source" ] || { echo "draw.sh: $random_source is missing"; exit 1; }

# Candidate lines: class, unit, file, line and the operators that fit
python3 dv/mutants/mutants.py candidates "$table" > "$work/candidates.tsv"

# Half of the rows on control lines (conditions, states, handshakes, credits and
# enables) and half on the other code lines, unless CONTROL says how many are
# control rows, which keeps the table at half after rows have left it
control=${2:-$((count / 2))}
other=$((count - control))
{
  grep -P '^control\t' "$work/candidates.tsv" | shuf -n "$control" --random-source="$random_source"
  grep -P '^other\t' "$work/candidates.tsv" | shuf -n "$other" --random-source="$random_source"
} > "$work/drawn.tsv" || true
drawn=$(wc -l < "$work/drawn.tsv")
[ "$drawn" -eq "$count" ] || { echo "draw.sh: only $drawn candidate lines for $count rows"; exit 1; }

# Rows
python3 dv/mutants/mutants.py rows "$table" "$work/drawn.tsv"
