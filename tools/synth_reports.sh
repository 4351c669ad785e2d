#!/usr/bin/env bash
set -euo pipefail
out_dir=$1
top=$2

for report in results.txt wns.txt tns.txt worst_paths.txt endpoints.txt endpoints_all.txt estimate.txt \
              cells.txt "${top}.v"; do
  if [ ! -s "${out_dir}/${report}" ]; then
    echo "FAIL synthesis: ${out_dir}/${report} missing or empty" >&2
    exit 1
  fi
done

python3 "$(dirname "$0")/synth_units.py" "${out_dir}/endpoints_all.txt" "${out_dir}/units.txt"

grep -h -E 'wns|tns' "${out_dir}/wns.txt" "${out_dir}/tns.txt"
grep -E "\[FLOW-04[0-4]\]" "${out_dir}/synth.log" || true
echo "synthesis reports in ${out_dir}"
