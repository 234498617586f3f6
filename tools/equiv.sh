#!/usr/bin/env bash
# Unit equivalence proof
#   args: top file_list work_folder netlist...
# Every netlist lies in work_folder/in, beside the stages folder of the
# synthesis run that made it.
set -u

top=$1
file_list=$2
work=$(realpath "$3")
shift 3
netlists=("$@")

# Check the inputs
for netlist in "${netlists[@]}"; do
  if [ ! -f "$work/in/$netlist" ]; then
    echo "equiv: $work/in/$netlist is missing"
    exit 1
  fi
done
if [ ! -f "$work/in/stages/hints.lec" ]; then
  echo "equiv: $work/in/stages holds no stages of a synthesis run"
  exit 1
fi

# Write the reference from the RTL
lib_args=()
lib_list=()
for lib in $CK_EQUIV_LIBS; do
  lib_args+=(--lib "$lib")
  lib_list+=("'$lib'")
done
echo "equiv: writing the reference of $top"
if ! gatesyn ref --top "$top" "${lib_args[@]}" --findings "$work/in/ref.findings" \
  -o "$work/in/ref.v" -f "$file_list" > "$work/ref.log" 2>&1; then
  tail -n 20 "$work/ref.log"
  echo "equiv: the reference of $top was refused"
  exit 1
fi

# List the x and open cases of the reference
# The jobs keep golden_x free, so a netlist must agree whatever such an x
# holds. That is stricter than the dont_care that these findings allow.
grep -E '^(x|undriven|full_case|parallel_case) ' "$work/in/ref.findings" | sed 's/^/equiv: finding: /'

# Prove each netlist in the work folder, as the checker refuses inputs beside its job
failed=0
libs=$(IFS=,; echo "${lib_list[*]}")
for netlist in "${netlists[@]}"; do
  name=${netlist%.v}
  job="$work/$name.yaml"
  cat > "$job" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/$netlist', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: '$name.json'
budget_wall_s: ${CK_EQUIV_WALL:-1800}
JOB
  echo "equiv: proving $netlist against the RTL of $top"
  start=$(date +%s)
  (cd "$work" && eqcheck --config "$name.yaml") > "$work/$name.log" 2>&1
  status=$?
  seconds=$(( $(date +%s) - start ))
  grep -m1 'Verdict:' "$work/$name.log" | sed 's/^.*Verdict: /equiv: verdict: /'
  case $status in
    0) echo "equiv: $netlist is equivalent to the RTL ($seconds s)" ;;
    1) echo "equiv: $netlist differs from the RTL ($seconds s), see $work/$name.log"; failed=1 ;;
    2) echo "equiv: no answer on $netlist ($seconds s), which is not a pass"; failed=1 ;;
    *) echo "equiv: the check of $netlist could not run (exit $status), see $work/$name.log"; failed=1 ;;
  esac
done
exit $failed
