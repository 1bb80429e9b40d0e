#!/usr/bin/env bash
# ============================================================================
# equiv.sh : eqcheck of one routed layout against its RTL
# ============================================================================
# Settings come from the environment, set by EQUIV_CMD in tools/tools.mk.

set -uo pipefail

name=$1
top=$2
params=$3
file_list=$4
layout_dir=$5
out_dir=$6

start=$(date +%s)
work=$out_dir/$name
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)

# One line of name, result and seconds, and exit 0 only on a proof
finish() {
  local result=$1
  local line
  line=$(printf '%-16s %-40s %6d s' "$name" "$result" $(($(date +%s) - start)))
  echo "$line" | tee "$work/result.txt"
  [[ $result == PASS* ]]
  exit
}

# Routed netlist
netlist=$layout_dir/$name/results/asap7/$name/base/6_final.v
[[ -s $netlist ]] || finish "FAIL no routed netlist"
cp "$netlist" "$work/in/net.v"

# Libraries, defines and parameters
lib_args=()
for lib in $EQUIV_LIBS; do
  lib_args+=(--lib "$lib")
done
read_args=()
for define in $EQUIV_DEFINES; do
  read_args+=(-D "$define")
done
for param in $params; do
  [[ $param == - ]] || read_args+=(-G "$param")
done

# Stages
# The layout's own synthesis run keeps them beside its netlist. Without
# them, synthesis runs here with the same sources and defines. They only
# guide the search.
hints=()
if [[ -d $layout_dir/$name/synth/stages ]]; then
  cp -r "$layout_dir/$name/synth/stages" "$work/in/stages"
  hints+=("'in/stages'")
  if [[ -d $layout_dir/$name/synth/hints ]]; then
    cp -r "$layout_dir/$name/synth/hints" "$work/in/hints"
    hints+=("'in/hints'")
  fi
else
  dont_use=()
  for pattern in $EQUIV_DONT_USE; do
    dont_use+=(--dont-use "$pattern")
  done
  gatesyn --top "$top" "${lib_args[@]}" "${dont_use[@]}" --sdc "$EQUIV_SDC" --same-polarity \
    --threads "$EQUIV_THREADS" "${read_args[@]}" --stages "$work/in/stages" \
    -o "$work/synth.v" -f "$file_list" > "$work/synth.log" 2>&1 < /dev/null ||
    finish "FAIL synthesis (synth.log)"
  hints+=("'in/stages'")
fi

# Reference
# The RAM macros are read from their Liberty files, which give no
# function, so they are black boxes of the reference and of the netlist
# and are compared at their pins.
gatesyn ref --top "$top" "${lib_args[@]}" "${read_args[@]}" --findings "$work/in/findings.txt" \
  -o "$work/in/ref.v" -f "$file_list" > "$work/ref.log" 2>&1 < /dev/null ||
  finish "FAIL reference (ref.log)"

if grep -qE '^(z|stop) ' "$work/in/findings.txt"; then
  finish "FAIL reference findings (findings.txt)"
fi

# An x in the reference comes from a case without a default or a value
# that the RTL leaves open, and may then be any value in the netlist.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/in/findings.txt"; then
  golden_x=dont_care
fi

# Job
quoted_libs=$(printf "'%s', " $EQUIV_LIBS)
quoted_clocks=$(printf "'%s', " $EQUIV_CLOCKS)
quoted_hints=$(
  IFS=,
  echo "${hints[*]}"
)
cat > "$work/job.yaml" << EOF
input_paths:
  - ['in/ref.v']
  - ['in/net.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${quoted_libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: [${quoted_clocks%, }]
hints: [$quoted_hints]
budget_wall_s: $EQUIV_WALL_S
threads: $EQUIV_THREADS
report_json: report.json
log_file: eqcheck.log
EOF

# Check
# eqcheck runs in the real folder with its inputs one folder below.
(cd "$work" && eqcheck --config job.yaml > run.log 2>&1 < /dev/null)
status=$?
case $status in
  0) finish "PASS" ;;
  1) finish "FAIL not equivalent (run.log)" ;;
  2) finish "FAIL no answer (run.log)" ;;
  *) finish "FAIL exit $status (run.log)" ;;
esac
