#!/usr/bin/env bash
# Proves a surviving mutant equivalent to the RTL with eqy: dv/mutants/equiv.sh ID TOP [OUT]
# TOP is the module that holds the row's line, taken with its default parameters.
set -euo pipefail

id=$1
top=$2
cd "$(dirname "$0")/../.."
root=$PWD
out=$(mkdir -p "${3:-build/equiv}/$id" && cd "${3:-build/equiv}/$id" && pwd)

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
  echo "read_slang -DSYNTHESIS -DHYD_BEHAVIORAL_RAM $(printf "$prefix/%s " "${sources[@]}") --top $top"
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
eqy -f "$id.eqy" > eqy.log 2>&1 || { tail -n 5 eqy.log; echo "$id: not proved equivalent"; exit 1; }
grep -q "DONE (PASS" eqy.log || { echo "$id: not proved equivalent"; exit 1; }
echo "$id: proved equivalent ($top)"
