#!/usr/bin/env bash
# =============================================================================
# synth.sh : runs synthesis and checks its report
# =============================================================================
set -euo pipefail
out_dir=${1:-build/synth}
file_list=${2:-rtl/kme.f}
top=${3:-kme_top}
mkdir -p "$out_dir"
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow folder}"
export TMPDIR=/tmp
gatesyn tools/synth.tcl "$out_dir" "$file_list" "$top" 2>&1 | tee "$out_dir/synth.log"
status=${PIPESTATUS[0]}
if [ "$status" -ne 0 ]; then
  echo "synthesis failed with status $status"
  exit 1
fi
python3 tools/synth_summary.py "$out_dir/synth.log" "$top" | tee "$out_dir/summary.txt"
