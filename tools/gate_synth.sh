#!/usr/bin/env bash
# Synthesis for the gate-level checks, with the stages that guide the equivalence proof
# Usage: tools/gate_synth.sh TOP FLAT_FILE_LIST SDC OUT_DIR
set -euo pipefail

top=$1
flist=$2
sdc=$3
out=$4

command -v gatesyn > /dev/null || { echo "gatesyn is not on PATH"; exit 1; }
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}"
rm -rf "$out"
mkdir -p "$out"

# The macros' simulation models stay out, since the macros are library cells here
grep -v '/macros/' "$flist" > "$out/sources.f"
macros=$(grep '/macros/' "$flist" | xargs -r -n 1 basename | sed 's/\.sv$//' | tr '\n' ' ')

set +e
gatesyn --run-record "$out/synth.json" tools/synth.tcl "$top" "$out/sources.f" "$sdc" "$out" \
  "$FLOW_HOME/platforms/asap7" "${GATE_THREADS:-4}" "$macros" stages > "$out/synth.log" 2>&1
status=$?
set -e

[ "$status" -eq 0 ] && [ -s "$out/$top.v" ] || { echo "synthesis of $top failed (exit $status, $out/synth.log)"; exit 1; }
grep -E '\[FLOW-04[0-2]\]' "$out/synth.log" || true
echo "synthesis of $top: $out/$top.v"
