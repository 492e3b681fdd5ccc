#!/usr/bin/env bash
# Crossbar and response-return unit tests: both builds, fixed seeds, under the simulator and Verilator
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${HYD_BUILD_DIR:-$root/build/unit/xbar}
seeds=${SEEDS:-"1 2 3"}
mkdir -p "$out"
cd "$root" || exit 1

# Simulator command line, from the tool include
. dv/unit/sim_vars.sh

passed=0
failed=0

# A run passes on exit 0 with its own summary line and no error in the log
judge() {
  local name=$1 rc=$2 log=$3
  if [ "$rc" -eq 0 ] && grep -qE '[1-9][0-9]* passed, 0 failed' "$log" && ! grep -qE '^ERROR|%Error' "$log"; then
    passed=$((passed + 1))
    echo "PASS $name"
  else
    failed=$((failed + 1))
    echo "FAIL $name (exit $rc, $log)"
    grep -m 5 -E 'ERROR|Error|error' "$log"
  fi
}

# name and defines of each build
configs=("array" "edge XBAR_TB_EDGE")

for config in "${configs[@]}"; do
  set -- $config
  name=$1
  shift
  defines="$*"

  # Simulator
  for seed in $seeds; do
    log=$out/sim-$name-$seed.log
    if [ -z "$sim" ]; then
      echo "no simulator command in tools/tools.mk" > "$log"
      judge "sim $name seed $seed" 1 "$log"
      continue
    fi
    $sim -f dv/unit/xbar/xbar_tb.f $(for d in $defines; do printf '%s%s ' "$sim_define" "$d"; done) \
      $sim_top xbar_tb $sim_seed "$seed" +seed="$seed" > "$log" 2>&1
    judge "sim $name seed $seed" $? "$log"
  done

  # Verilator
  obj=$out/verilator-$name
  log=$out/verilator-$name-build.log
  if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 4 \
    $(for d in $defines; do printf '+define+%s ' "$d"; done) -f dv/unit/xbar/xbar_tb.f \
    --top-module xbar_tb -Mdir "$obj" > "$log" 2>&1; then
    for seed in $seeds; do
      runlog=$out/verilator-$name-$seed.log
      "$obj/Vxbar_tb" +seed="$seed" +verilator+seed+"$seed" > "$runlog" 2>&1
      judge "verilator $name seed $seed" $? "$runlog"
    done
  else
    judge "verilator $name build" 1 "$log"
  fi
done

echo "xbar: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
