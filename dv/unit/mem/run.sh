#!/usr/bin/env bash
# Memory port unit tests: both client counts, fixed seeds, under the simulator and Verilator
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${HYD_BUILD_DIR:-$root/build/unit/mem}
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

# name clients first_slice
configs=("one 1 2" "two 2 0")

for config in "${configs[@]}"; do
  set -- $config
  name=$1 clients=$2 first=$3
  defines="MEM_TB_CLIENTS=$clients MEM_TB_FIRST_SLICE=$first"

  # Simulator
  for seed in $seeds; do
    log=$out/sim-$name-$seed.log
    if [ -z "$sim" ]; then
      echo "no simulator command in tools/tools.mk" > "$log"
      judge "sim $name seed $seed" 1 "$log"
      continue
    fi
    $sim -f dv/unit/mem/mem_tb.f $(for d in $defines; do printf '%s%s ' "$sim_define" "$d"; done) \
      $sim_top mem_tb $sim_seed "$seed" +seed="$seed" > "$log" 2>&1
    judge "sim $name seed $seed" $? "$log"
  done

  # Verilator
  obj=$out/verilator-$name
  log=$out/verilator-$name-build.log
  if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 4 \
    $(for d in $defines; do printf '+define+%s ' "$d"; done) -f dv/unit/mem/mem_tb.f \
    --top-module mem_tb -Mdir "$obj" > "$log" 2>&1; then
    for seed in $seeds; do
      runlog=$out/verilator-$name-$seed.log
      "$obj/Vmem_tb" +seed="$seed" +verilator+seed+"$seed" > "$runlog" 2>&1
      judge "verilator $name seed $seed" $? "$runlog"
    done
  else
    judge "verilator $name build" 1 "$log"
  fi
done

echo "mem: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
