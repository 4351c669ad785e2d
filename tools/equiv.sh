#!/usr/bin/env bash
# usage: equiv.sh TOP FILE_LIST NETLIST STAGES OUT_DIR "LIBERTY_FILES" "BLACKBOX_MODULES"
set -uo pipefail
top=$1
file_list=$2
netlist=$3
stages=$4
out_dir=$5
liberty_files=$6
blackboxes=$7

for tool in gatesyn eqcheck; do
  command -v "$tool" > /dev/null || { echo "FAIL $top: $tool not found" >&2; exit 1; }
done
for input in "$netlist" "$stages" "$file_list"; do
  [ -e "$input" ] || { echo "FAIL $top: $input missing" >&2; exit 1; }
done

# The checker refuses inputs in its working folder and paths through links, so it runs in the
# real folder with its inputs one folder below.
rm -rf "$out_dir" && mkdir -p "$out_dir/in" || exit 1
out_dir=$(realpath "$out_dir")
cp "$netlist" "$out_dir/in/net.v" && cp -r "$stages" "$out_dir/in/stages" || exit 1

# REFERENCE
# The RAM macros stay black boxes in both designs, so they are compared at their pins.
lib_args=()
for lib in $liberty_files; do lib_args+=(--lib "$lib"); done
box_args=()
for box in $blackboxes; do box_args+=(--blackbox "$box"); done
mapfile -t sources < <(sed -e 's|//.*||' "$file_list" | grep -v '^[[:space:]]*$')
gatesyn ref --top "$top" "${lib_args[@]}" "${box_args[@]}" --ignore-assertions \
  --findings "$out_dir/in/findings.txt" -o "$out_dir/in/ref.v" "${sources[@]}" > "$out_dir/ref.log" 2>&1 \
  || { echo "FAIL $top: reference not written, see $out_dir/ref.log" >&2; exit 1; }

# Where the RTL itself leaves a value open (x, undriven nets, full or parallel case), the
# reference's x is taken as don't care, and the result line says so.
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case) ' "$out_dir/in/findings.txt"; then
  golden_x=dont_care
fi

# JOB
# Both designs are compared from the end of a one-cycle synchronous reset, as the
# specification starts the core.
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$(printf "'%s', " $liberty_files | sed 's/, $//')]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  echo "reset: {rst_ni: 0}"
  echo "reset_cycles: 1"
  echo "hints: ['in/stages']"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
  echo "trace_vcd: 'difference.vcd'"
  echo "budget_wall_s: ${EQUIV_WALL_S:-3600}"
  echo "threads: ${EQUIV_THREADS:-2}"
} > "$out_dir/job.yaml"

# CHECK
# Only exit 0 is a proof; 2 is no answer and counts as a failure.
start=$(date +%s)
(cd "$out_dir" && eqcheck --config job.yaml > run.log 2>&1)
status=$?
seconds=$(( $(date +%s) - start ))
echo "$top golden_x=$golden_x exit=$status seconds=$seconds" > "$out_dir/result.txt"
case $status in
  0) echo "pass $top: routed netlist equal to the RTL (golden_x $golden_x, ${seconds} s)" ;;
  1) echo "FAIL $top: not equivalent, see $out_dir/run.log" ;;
  2) echo "FAIL $top: no answer within the budget, see $out_dir/run.log" ;;
  *) echo "FAIL $top: check refused or could not run (exit $status), see $out_dir/run.log" ;;
esac
exit $(( status != 0 ))
