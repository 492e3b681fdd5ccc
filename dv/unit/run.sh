#!/usr/bin/env bash
# Builds and runs the testbenches of one unit as dv/unit/runs.txt lists them
#
# usage: dv/unit/run.sh UNIT OUT
# The Makefile sets SIM, SIM_TOP, SIM_SEED and SIM_DEFINE from the tool include,
# VERILATOR_FLAGS, TOOLS (sim, verilator or both) and, for coverage, COVERAGE_DIR.
set -u
cd "$(dirname "$0")/../.." || exit 1

unit=$1
out=$2/$unit
tools=${TOOLS:-both}
list=dv/unit/$unit/${unit}_tb.f
mkdir -p "$out"

passed=0
failed=0
declare -A top cases defines built

# Result of one run
judge() {
  local name=$1 log=$2 status=$3 expected=$4 line count=0 bad=0
  line=$(grep -oE '[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ -n "$line" ]; then
    read -r count _ bad _ <<< "${line//,/}"
  else
    count=$(grep -c '^PASS ' "$log")
  fi
  if [ "$status" -eq 0 ] && [ "$count" -ge "$expected" ] && [ "$bad" -eq 0 ] &&
    ! grep -qE '^(FAIL|ERROR)|%Error|%Fatal' "$log"; then
    passed=$((passed + 1))
    echo "PASS $name"
  else
    failed=$((failed + 1))
    echo "FAIL $name (exit $status, $count of $expected cases passed, $log)"
    grep -m 3 -E '^(FAIL|ERROR)|%Error|%Fatal' "$log" | sed 's/^/  /'
  fi
}

prefixed() {
  local prefix=$1 word
  shift
  for word in "$@"; do printf '%s%s ' "$prefix" "$word"; done
}

# Verilator model of a bench, built once
verilate() {
  local bench=$1
  [ -n "${built[$bench]:-}" ] && return "${built[$bench]}"
  verilator $VERILATOR_FLAGS $(prefixed +define+ ${defines[$bench]}) -f "$list" \
    --top-module "${top[$bench]}" -Mdir "$out/$bench.obj" > "$out/$bench.build.log" 2>&1
  built[$bench]=$?
  return "${built[$bench]}"
}

simulate() {
  local bench=$1 seed=$2 log=$3
  shift 3
  if [ -z "${SIM:-}" ]; then
    echo "no simulator command in the tool include" > "$log"
    return 1
  fi
  $SIM -f "$list" $(prefixed "$SIM_DEFINE" ${defines[$bench]}) $SIM_TOP "${top[$bench]}" \
    $SIM_SEED "$seed" +seed="$seed" "$@" > "$log" 2>&1
}

runs=0
while read -r kind name first second rest; do
  [ "${name%%-*}" = "$unit" ] || continue
  case $kind in
    bench)
      top[$name]=$first
      cases[$name]=$second
      defines[$name]=$rest
      ;;
    run)
      for tool in sim verilator; do
        [ "$first" = both ] || [ "$first" = "$tool" ] || continue
        [ "$tools" = both ] || [ "$tools" = "$tool" ] || continue
        for seed in ${second//,/ }; do
          runs=$((runs + 1))
          log=$out/$tool.$runs.log
          what="$tool $name seed $seed $rest"
          if [ $tool = sim ]; then
            simulate "$name" "$seed" "$log" $rest
            judge "$what" "$log" $? "${cases[$name]}"
          elif ! verilate "$name"; then
            cp "$out/$name.build.log" "$log"
            judge "$what (build)" "$log" 1 "${cases[$name]}"
          else
            "$out/$name.obj/V${top[$name]}" +verilator+seed+"$seed" +seed="$seed" $rest \
              ${COVERAGE_DIR:++verilator+coverage+file+$COVERAGE_DIR/unit-$name.$runs.dat} \
              > "$log" 2>&1
            judge "$what" "$log" $? "${cases[$name]}"
          fi
        done
      done
      ;;
  esac
done < <(grep -E '^(bench|run) ' dv/unit/runs.txt)

[ "$runs" -gt 0 ] || { echo "no runs of $unit in dv/unit/runs.txt"; failed=$((failed + 1)); }
echo "$unit: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
