#!/usr/bin/env bash
# Equivalence of a synthesized or routed netlist with the RTL of its build top
# Usage: tools/eqcheck.sh TOP FLAT_FILE_LIST NETLIST STAGES_DIR|- OUT_DIR [PARAMETER=VALUE..]
# Exits 0 only when eqcheck proves the two equal; no answer (2) is a failure.
set -euo pipefail

top=$1
flist=$2
netlist=$3
stages=$4
out=$5
shift 5
parameters=()
for parameter in "$@"; do
  parameters+=(-G "$parameter")
done
wall=${EQCHECK_WALL:-3600}

for tool in gatesyn eqcheck; do
  command -v $tool > /dev/null || { echo "$tool is not on PATH"; exit 1; }
done
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}"
[ -s "$netlist" ] || { echo "no netlist at $netlist"; exit 1; }
if [ "$stages" != - ]; then
  [ -d "$stages" ] || { echo "no stages folder at $stages"; exit 1; }
fi

# eqcheck refuses paths through symbolic links and inputs in its working folder,
# so it runs in the real output folder with every input copied one folder below.
rm -rf "$out"
mkdir -p "$out/in/lib"
out=$(realpath "$out")
flist=$(realpath "$flist")
netlist=$(realpath "$netlist")
[ "$stages" = - ] || stages=$(realpath "$stages")

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cells="asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
macros=$(grep '/macros/' "$flist" | xargs -r -n 1 basename | sed 's/\.sv$//')

libs=()
for name in $cells; do
  plain=${name%.gz}
  if [ "$name" != "$plain" ]; then
    gunzip -c "$lib_dir/$name" > "$out/in/lib/$plain"
  else
    cp "$lib_dir/$name" "$out/in/lib/$plain"
  fi
  libs+=("in/lib/$plain")
done
boxes=()
for macro in $macros; do
  cp "$lib_dir/$macro.lib" "$out/in/lib/"
  libs+=("in/lib/$macro.lib")
  boxes+=(--blackbox "$macro")
done

cp "$netlist" "$out/in/net.v"
hints=""
if [ "$stages" != - ]; then
  cp -r "$stages" "$out/in/stages"
  hints="hints: ['in/stages']"
fi

cd "$(git -C "$(dirname "$0")" rev-parse --show-toplevel)"
grep -v '/macros/' "$flist" > "$out/in/sources.f"

# Reference: the RTL as word-level cells, the macros as black boxes
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$out/$lib")
done
start=$SECONDS
gatesyn ref --top "$top" "${parameters[@]}" "${lib_args[@]}" "${boxes[@]}" -o "$out/in/ref.v" \
  --findings "$out/findings.txt" $(cat "$out/in/sources.f") > "$out/ref.log" 2>&1 ||
  { echo "reference of $top failed ($out/ref.log)"; exit 1; }

# An x of the reference (a read past an array's end) lets any value pass, and
# the pass line says so.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$out/findings.txt"; then
  golden_x=dont_care
fi

# Tap, filler and decap cells of a routed netlist hold no logic
ignored=$(grep -oE '^\s*(TAPCELL|FILLER|DECAP)[A-Za-z0-9_]*' "$out/in/net.v" | sort -u | tr -d ' ' |
  sed "s/.*/'&'/" | paste -sd, - || true)
ignored_line=""
[ -z "$ignored" ] || ignored_line="ignored_cells: [$ignored]"

quoted_libs=$(printf "'%s', " "${libs[@]}")
cat > "$out/job.yaml" << JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${quoted_libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
$hints
$ignored_line
budget_wall_s: $wall
threads: ${EQCHECK_THREADS:-4}
report_json: report.json
log_file: eqcheck.log
JOB

cd "$out"
set +e
eqcheck --config job.yaml > run.log 2>&1
status=$?
set -e
elapsed=$((SECONDS - start))
echo "eqcheck exit $status after $elapsed s (golden_x $golden_x)" > result.txt
tail -n 5 run.log >> result.txt
cat result.txt
case $status in
  0) echo "PASS equivalence of $top" ;;
  2) echo "FAIL equivalence of $top: no answer ($(grep -o 'INCONCLUSIVE.*' run.log | tail -n 1))" ;;
  *) echo "FAIL equivalence of $top: exit $status" ;;
esac
exit $status
