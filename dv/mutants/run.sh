#!/usr/bin/env bash
# Runs mutants, each on its own copy of the tree
# Usage: dv/mutants/run.sh [--enabled] [--jobs N] [--out DIR] [ID..]
set -euo pipefail

# A failing test kills the mutant, and so do the testbench's watchdog and a
# time-out, since both fail the test. A mutant whose unit no longer compiles is
# reported as not built, and one whose line is gone as gone. Both count as failed
# until the row leaves the table. Each test first runs once on an unchanged copy,
# because a test that fails there kills nothing.

# The make calls below are our own, whatever make started this script.
unset MAKEFLAGS MFLAGS MAKELEVEL

cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
enabled_list=dv/mutants/enabled.txt
helper=dv/mutants/mutants.py

out=build/mutants
jobs=$(nproc)
enabled=0
one=""
ids=()
while [ $# -gt 0 ]; do
  case "$1" in
    --enabled) enabled=1 ;;
    --jobs) jobs=$2; shift ;;
    --out) out=$2; shift ;;
    --one) one=$2; shift ;;
    -*) echo "run.sh: unknown option $1"; exit 2 ;;
    *) ids+=("$1") ;;
  esac
  shift
done
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Copy of the tree without build outputs and history
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  tar -C "$root" --exclude=./build --exclude=./.git --exclude=obj_dir -cf - . | tar -C "$1" -xf -
}

# Test of a row: unit:<unit> or top:<test>[:<build>[:<seed>]]. Runs in the copy $1
# with outputs under $2 and prints the make target and the result file.
test_target() {
  local test=$1 kind name build seed
  IFS=: read -r kind name build seed <<< "$test"
  case "$kind" in
    unit)
      echo "test-unit-$name $2/results/test-array/unit-$name"
      ;;
    top)
      build=${build:-array}
      if [ -z "$seed" ]; then
        seed=$(awk -v test="$name" -v build="$build" \
          '$1 == test && $2 == build { print $3; exit }' dv/tests/testlist.txt 2> /dev/null || true)
      fi
      [ -n "$seed" ] || { echo "none"; return; }
      echo "test-run-$name.$seed.gate BUILD=$build $2/results/test-$build/$name.$seed"
      ;;
    *) echo "none" ;;
  esac
}

# Runs a test in a copy and prints PASS or FAIL with the result file's note
run_test() {
  local tree=$1 outputs=$2 test=$3 words result
  words=$(test_target "$test" "$outputs")
  [ "$words" != none ] || { echo "FAIL unknown test $test"; return; }
  result=${words##* }
  # shellcheck disable=SC2086
  make -C "$tree" ${words% *} OUT="$outputs" JOBS=1 > "$outputs.log" 2>&1 || true
  if [ -f "$result" ]; then
    cat "$result"
  else
    echo "FAIL no result ($outputs.log)"
  fi
}

# One mutant
if [ -n "$one" ]; then
  read -r id unit test waiver < <(python3 "$helper" show "$table" | awk -v id="$one" '$1 == id')
  dir=$out/$id
  result_file=$out/results/$id
  copy_tree "$dir/tree"
  set +e
  python3 "$helper" apply "$table" "$id" "$dir/tree" > "$dir/apply.log" 2>&1
  applied=$?
  set -e
  if [ $applied -eq 3 ]; then
    echo "gone ($(tail -n 1 "$dir/apply.log" | sed "s/^gone: //"))" > "$result_file"
  elif [ $applied -ne 0 ]; then
    echo "error could not apply ($dir/apply.log)" > "$result_file"
  elif ! make -C "$dir/tree" "unit-build-$unit" OUT="$dir/out" > "$dir/build.log" 2>&1; then
    echo "not-built ($dir/build.log)" > "$result_file"
  else
    read -r status passed failed note <<< "$(run_test "$dir/tree" "$dir/out" "$test")"
    case "$status" in
      PASS) echo "survived" > "$result_file" ;;
      *) echo "killed${note:+ ($note)}" > "$result_file" ;;
    esac
  fi
  exit 0
fi

# Rows to run
if [ $enabled -eq 1 ]; then
  units=$(grep -v '^#' "$enabled_list" 2> /dev/null | awk 'NF { print $1 }' | tr '\n' ' ' || true)
  if [ -z "$units" ]; then
    echo "mutants: no unit is enabled in $enabled_list"
    echo "mutants: 0 passed, 0 failed"
    exit 0
  fi
  # shellcheck disable=SC2086
  python3 "$helper" show "$table" $units > "$out/rows.tsv"
  echo "mutants: units $units"
else
  python3 "$helper" show "$table" > "$out/all.tsv"
  if [ ${#ids[@]} -gt 0 ]; then
    printf '%s\n' "${ids[@]}" | awk 'NR == FNR { keep[$1] = 1; next } $1 in keep' - "$out/all.tsv" > "$out/rows.tsv"
  else
    cp "$out/all.tsv" "$out/rows.tsv"
  fi
fi
if [ ! -s "$out/rows.tsv" ]; then
  echo "mutants: no row of $table to run"
  echo "mutants: 0 passed, 1 failed"
  exit 1
fi

# Baseline: every test of the rows once on an unchanged copy
rm -rf "$out/results" "$out/base"
mkdir -p "$out/results" "$out/base"
copy_tree "$out/base/tree"
failed=0
passed=0
for test in $(cut -f 3 "$out/rows.tsv" | sort -u); do
  key=${test//:/-}
  outcome=$(run_test "$out/base/tree" "$out/base/$key" "$test")
  echo "$outcome" > "$out/base/$key.result"
  printf '  base      %-28s %s\n' "$test" "$outcome"
done
for unit in $(cut -f 2 "$out/rows.tsv" | sort -u); do
  if ! make -C "$out/base/tree" "unit-build-$unit" OUT="$out/base/out" > "$out/base/build-$unit.log" 2>&1; then
    echo "  base      $unit does not compile ($out/base/build-$unit.log)"
    failed=$((failed + 1))
  fi
done

# Mutants, in parallel
cut -f 1 "$out/rows.tsv" | xargs -P "$jobs" -I '{}' bash "$0" --one '{}' --out "$out"

# Results
waivers=$(python3 "$helper" show "$table" | awk -F '\t' '$4 != "-" && $4 !~ /^(equivalent|known):/' | wc -l)
known=0
while IFS=$'\t' read -r id unit test waiver; do
  key=${test//:/-}
  result=$(cat "$out/results/$id" 2> /dev/null || echo "error no result")
  base=$(cat "$out/base/$key.result")
  case "$result" in
    killed*)
      if [[ "$base" == PASS* ]]; then
        passed=$((passed + 1))
      else
        result="no-baseline $test fails unchanged"
        failed=$((failed + 1))
      fi
      ;;
    survived)
      # equivalent: proved by dv/mutants/equiv.sh; known: a listed gap that
      # still needs its test, reported and counted in neither total
      case "$waiver" in
        -) failed=$((failed + 1)) ;;
        equivalent:*)
          result="survived, proved equivalent: ${waiver#equivalent: }"
          passed=$((passed + 1))
          ;;
        known:*)
          result="survived, known: ${waiver#known: }"
          known=$((known + 1))
          ;;
        *)
          result="survived, waived: $waiver"
          passed=$((passed + 1))
          ;;
      esac
      ;;
    *) failed=$((failed + 1)) ;;
  esac
  printf '  %-4s %-7s %-22s %s\n' "$id" "$unit" "$test" "$result"
done < "$out/rows.tsv"
if [ "$waivers" -gt 2 ]; then
  echo "  the table waives $waivers survivors, and two at most may be waived"
  failed=$((failed + 1))
fi
[ "$known" -eq 0 ] || echo "  $known known survivors, listed in the table and not counted"
echo "mutants: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
