#!/usr/bin/env bash
# Prove a synthesized or routed netlist equal to the RTL with eqcheck
# usage: equiv.sh DIR TOP FILE_LIST NETLIST STAGES_DIR DEFINES PARAMETERS BUDGET LIBERTY..
# DIR is a real folder; the inputs are copied into DIR/in, one folder below the job. PARAMETERS
# are NAME=VALUE words for the top, as given to synthesis. BUDGET is the wall time in seconds.
# EQUIV_THREADS, if set, caps eqcheck's threads.
set -euo pipefail

if [ $# -lt 9 ]; then
  echo "usage: equiv.sh DIR TOP FILE_LIST NETLIST STAGES_DIR DEFINES PARAMETERS BUDGET LIBERTY.." >&2
  exit 2
fi
dir=$1
top=$2
list=$3
netlist=$4
stages=$5
defines=$6
parameters=$7
budget=$8
shift 8
libs=("$@")

rm -rf "$dir"
mkdir -p "$dir/in"
dir=$(realpath "$dir")
cp "$netlist" "$dir/in/net.v"
cp -r "$stages" "$dir/in/stages"

define_flags=()
for name in $defines; do
  define_flags+=(-D "$name")
done
parameter_flags=()
for setting in $parameters; do
  parameter_flags+=(-G "$setting")
done
lib_flags=()
for lib in "${libs[@]}"; do
  lib_flags+=(--lib "$lib")
done

# Word-level reference of the RTL, with its findings
gatesyn ref --top "$top" "${lib_flags[@]}" "${define_flags[@]}" "${parameter_flags[@]}" \
  --ignore-assertions \
  --findings "$dir/in/ref.findings" -o "$dir/in/ref.v" -f "$list" > "$dir/ref.log" 2>&1

# An x or a case left open in the RTL lets the netlist take any value there
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case)\b' "$dir/in/ref.findings"; then
  golden_x=dont_care
fi

# Clocks: i_clk, or each bit of the stage clock ports of a sub-module behind the clock gates.
# Several clocks need control_rule off, so glitches on them are not looked for.
clocks="'i_clk'"
control_rule=""
stage_clk=$(sed -n 's/^ *input \[\([0-9]*\):\([0-9]*\)\] i_stage_clk;$/\1 \2/p' "$dir/in/ref.v" | head -1)
if [ -n "$stage_clk" ]; then
  read -r high low <<< "$stage_clk"
  clocks=$(for ((bit = low; bit <= high; bit++)); do printf "'i_stage_clk[%d]', " "$bit"; done)
  clocks=${clocks%, }
  control_rule="control_rule: off"
fi

lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$dir/job.yaml" << EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: [$clocks]
$control_rule
hints: ['in/stages']
report_json: 'report.json'
budget_wall_s: $budget
${EQUIV_THREADS:+threads: $EQUIV_THREADS}
EOF

cd "$dir"
eqcheck --config job.yaml > check.log 2>&1
