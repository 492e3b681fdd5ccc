#!/usr/bin/env bash
# Port unit test under the simulator and Verilator; SEED picks the seed, CONFIG=edge the edge build
set -u
cd "$(dirname "$0")/../../.." || exit 1
seed="${SEED:-1}"
out="${HYD_BUILD_DIR:-build/unit/port}"
mkdir -p "$out"
defines=""
[ "${CONFIG:-array}" = edge ] && defines="PORT_TB_EDGE"

# Simulator command line, from the tool include
. dv/unit/sim_vars.sh

# A run passes on exit 0 with its own summary line
passed=0
failed=0
judge() {
  if [ "$2" -eq 0 ] && grep -q '^1 passed, 0 failed' "$3"; then passed=$((passed + 1)); else failed=$((failed + 1)); echo "FAIL $1, see $3"; fi
}

if [ -n "$sim" ]; then $sim -f dv/unit/port/port_tb.f ${defines:+$sim_define$defines} $sim_top port_tb $sim_seed "$seed" > "$out/sim.log" 2>&1; else echo "no simulator command in tools/tools.mk" > "$out/sim.log"; false; fi; judge simulator $? "$out/sim.log"
verilator --binary --timing --assert -j 0 ${defines:++define+$defines} -f dv/unit/port/port_tb.f --top-module port_tb -Mdir "$out/verilator" > "$out/verilator.log" 2>&1 && "$out/verilator/Vport_tb" +verilator+seed+"$seed" >> "$out/verilator.log" 2>&1; judge verilator $? "$out/verilator.log"

echo "port: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
