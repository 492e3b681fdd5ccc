#!/usr/bin/env bash
# Full-size synthesis of one build top at the slow corner
# Usage: tools/synth.sh TOP FLAT_FILE_LIST SDC OUT_DIR
set -euo pipefail

top=$1
flist=$2
sdc=$3
out=$4

command -v gatesyn > /dev/null || { echo "gatesyn is not on PATH"; exit 1; }
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}"
mkdir -p "$out"

# Sources without the macros' simulation models, which become library cells
grep -v '/macros/' "$flist" > "$out/sources.f"
macros=$(grep '/macros/' "$flist" | xargs -r -n 1 basename | sed 's/\.sv$//' | tr '\n' ' ')

set +e
gatesyn --run-record "$out/synth.json" tools/synth.tcl "$top" "$out/sources.f" "$sdc" "$out" \
  "$FLOW_HOME/platforms/asap7" "$(nproc)" "$macros" 2>&1 | tee "$out/synth.log"
status=${PIPESTATUS[0]}
set -e

[ "$status" -eq 0 ] || { echo "synthesis of $top failed (exit $status)"; exit 1; }

# The layout estimate behind the slack, beside the ideal-clock figures of the report
{
  cat "$out/results.txt"
  grep -E '\[FLOW-04[0-2]\]' "$out/synth.log" || true
} > "$out/summary.txt"
echo "synthesis of $top: $out/summary.txt, $out/worst_paths.txt, $out/cells.txt"
cat "$out/summary.txt"
