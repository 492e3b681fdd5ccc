#!/usr/bin/env bash
# Synthesis with gatesyn and layout with laypnr of one unit, under the OpenROAD flow
# Usage: tools/pnr.sh UNIT WORK_HOME
set -euo pipefail

unit=$1
work=$2

for tool in gatesyn laypnr; do
  command -v $tool > /dev/null || { echo "$tool is not on PATH"; exit 1; }
done
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}"

# The flow's make must not inherit the options and variables of the project's.
flow=(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f "$FLOW_HOME/Makefile" -f tools/pnr.mk
  DESIGN_CONFIG="$PWD/syn/config.mk" WORK_HOME="$work" HYD_UNIT="$unit"
  OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="${PNR_CORES:-$(nproc)}")
results=$("${flow[@]}" print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: //p')

# The netlist and its SDC are passed as old files, so that the flow takes them
# as they are and does not run its own synthesis behind them.
"${flow[@]}" hyd-gatesyn
"${flow[@]}" -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish
