#!/usr/bin/env bash
# Proves a surviving mutant equivalent to the RTL with eqy
# Usage: dv/mutants/equiv.sh ID TOP [OUT] [--blackbox MODULE].. [--jobs N]
set -euo pipefail

# TOP is the module that holds the row's line, taken with its default parameters.
# A module named with --blackbox is left as a black box in both designs, so its
# inputs are compared and its outputs are free. That is sound for a row whose line
# lies outside the module, and it keeps RAM arrays and large submodules out of the
# proof.

id=$1
top=$2
shift 2
out_dir=build/equiv
jobs=2
blackboxes=()
while [ $# -gt 0 ]; do
  case "$1" in
    --blackbox) blackboxes+=("$2"); shift ;;
    --jobs) jobs=$2; shift ;;
    *) out_dir=$1 ;;
  esac
  shift
done
cd "$(dirname "$0")/../.."
root=$PWD
out=$(mkdir -p "$out_dir/$id" && cd "$out_dir/$id" && pwd)

# Sources of the array build, less the build tops
flatten() {
  local word rest
  while read -r word rest || [ -n "$word" ]; do
    case "$word" in
      '' | //* | \#*) ;;
      -f) flatten "$rest" ;;
      -* | +*) ;;
      *) echo "$word" ;;
    esac
  done < "$1"
}
mapfile -t sources < <(flatten rtl/hyd_array.f | grep -v '^rtl/top/')

# Gate: a copy of the sources with the row applied
rm -rf "$out/gate"
mkdir -p "$out/gate/rtl"
tar -cf - rtl | tar -C "$out/gate" -xf -
python3 dv/mutants/mutants.py apply dv/mutants/mutants.tsv "$id" "$out/gate"

design() {
  local prefix=$1
  echo "read_slang -DSYNTHESIS -DHYD_BEHAVIORAL_RAM $(printf "$prefix/%s " "${sources[@]}") --top $top" \
    "${blackboxes[@]/#/--blackboxed-module }"
  echo "prep -top $top"
  echo "memory_map"
}
{
  echo "[gold]"
  design "$root"
  echo
  echo "[gate]"
  design "$out/gate"
  echo
  echo "[strategy sat]"
  echo "use sat"
  echo "depth 5"
} > "$out/$id.eqy"

cd "$out"
eqy -f -j "$jobs" "$id.eqy" > eqy.log 2>&1 || { tail -n 5 eqy.log; echo "$id: not proved equivalent"; exit 1; }
grep -q "DONE (PASS" eqy.log || { echo "$id: not proved equivalent"; exit 1; }
echo "$id: proved equivalent ($top)"
