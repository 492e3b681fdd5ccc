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
mkdir -p "$out/kept"
rm -f "$out/units.tsv" "$out/kept/units.tsv" "$out/units.txt"

# Sources without the macros' simulation models, which become library cells
grep -v '/macros/' "$flist" > "$out/sources.f"
macros=$(grep '/macros/' "$flist" | xargs -r -n 1 basename | sed 's/\.sv$//' | tr '\n' ' ')

# run_synth HIERARCHY DIR: one build, flat or with every module kept
run_synth() {
  local status
  set +e
  gatesyn --run-record "$2/synth.json" tools/synth.tcl "$top" "$out/sources.f" "$sdc" "$2" \
    "$FLOW_HOME/platforms/asap7" "$(nproc)" "$macros" "$1" > "$2/synth.log" 2>&1
  status=$?
  set -e
  tail -n 5 "$2/synth.log"
  [ "$status" -eq 0 ] || { echo "synthesis of $top ($1) failed (exit $status)"; exit 1; }
}

run_synth flat "$out"

# The layout estimate behind the slack, beside the ideal-clock figures of the report
{
  cat "$out/results.txt"
  grep -E '\[FLOW-04[0-2]\]' "$out/synth.log" || true
} > "$out/summary.txt"

# Cells of each unit need the units kept apart, which a second build does
run_synth kept "$out/kept"

# Unit table: cells from the kept build, the rest from the flat netlist
for file in "$out/units.tsv" "$out/kept/units.tsv"; do
  [ -s "$file" ] || { echo "missing unit figures $file"; exit 1; }
done
awk -F '\t' -v top="$top" '
  function slack_min(a, b) { return (a == "none") ? b : (b == "none") ? a : (a + 0 < b + 0) ? a : b }
  NR == FNR { kept[$1] = $2; next }
  {
    if (!($1 in kept)) { missing = missing " " $1 }
    unit[++count] = $1; cells[$1] = kept[$1]; regs[$1] = $3; macros[$1] = $4; slack[$1] = $5
    kind = $1; gsub(/ [0-9]+/, "", kind)
    if (!(kind in kind_count)) { kinds[++kind_total] = kind; kind_slack[kind] = "none" }
    kind_count[kind]++; kind_cells[kind] += kept[$1]; kind_regs[kind] += $3
    kind_macros[kind] += $4; kind_slack[kind] = slack_min(kind_slack[kind], $5)
  }
  END {
    if (missing != "") { print "units missing from the kept build:" missing > "/dev/stderr"; exit 1 }
    form = "%-32s %10s %10s %7s %9s\n"
    printf "Units of %s. Cells come from the build that keeps every module apart (kept/), and\n", top
    printf "registers, macros and the worst setup slack from the flat netlist, by ideal clocks\n"
    printf "before repair as in worst_paths.txt. A path counts in the unit where it ends.\n\n"
    printf form, "unit", "cells", "registers", "macros", "slack ps"
    for (i = 1; i <= count; i++) {
      u = unit[i]; printf form, u, cells[u], regs[u], macros[u], slack[u]
    }
    printf "\n" form, "kind (instances)", "cells", "registers", "macros", "slack ps"
    for (i = 1; i <= kind_total; i++) {
      k = kinds[i]
      printf form, k " (" kind_count[k] ")", kind_cells[k], kind_regs[k], kind_macros[k], kind_slack[k]
      all_cells += kind_cells[k]; all_regs += kind_regs[k]; all_macros += kind_macros[k]
      all_slack = slack_min(all_slack == "" ? "none" : all_slack, kind_slack[k])
    }
    printf form, "all", all_cells, all_regs, all_macros, all_slack
  }' "$out/kept/units.tsv" "$out/units.tsv" > "$out/units.txt"

echo "synthesis of $top: $out/summary.txt, $out/units.txt, $out/worst_paths.txt, $out/cells.txt"
cat "$out/summary.txt" "$out/units.txt"
