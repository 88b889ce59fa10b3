#!/usr/bin/env bash
# =============================================================================
# eqcheck_pair.sh : proves one netlist equal to another
# =============================================================================
# Arguments: work folder, golden netlist, candidate netlist, top module
# (kme_top by default). Only a proof passes.
set -euo pipefail
work=$(realpath -m "${1:?work folder}")
golden=$(realpath "${2:?golden netlist}")
candidate=$(realpath "${3:?candidate netlist}")
top=${4:-kme_top}
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow folder}"
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
budget=${EQ_BUDGET_S:-3600}
threads=${EQ_THREADS:-2}
export TMPDIR=/tmp

# -----------------------------------------------------------------------------
# Inputs, one folder below the work folder
# -----------------------------------------------------------------------------
rm -rf "$work"
mkdir -p "$work/in"
cp "$golden" "$work/in/golden.v"
cp "$candidate" "$work/in/candidate.v"

# -----------------------------------------------------------------------------
# Job
# -----------------------------------------------------------------------------
# The RAM macros are cells of their Liberty files, so they are compared at
# their pins.
libs=""
for lib in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
           OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
           SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+="'$lib_dir/asap7sc7p5t_$lib', "
done
for macro in fakeram7_64x256 fakeram7_256x32 fakeram7_128x64; do
  libs+="'$lib_dir/$macro.lib', "
done
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/golden.v']
  - ['in/candidate.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
mode: replace
golden_x: free
clock: ['clk']
report_json: report.json
log_file: eqcheck.log
budget_wall_s: $budget
threads: $threads
JOB

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
start=$(date +%s)
set +e
(cd "$work" && eqcheck --config job.yaml > run.log 2>&1)
status=$?
set -e
seconds=$(( $(date +%s) - start ))
verdict=$(grep -o 'Verdict: .*' "$work/run.log" | tail -1 | cut -c1-160)
echo "$(basename "$work"): exit $status, $seconds s, ${verdict:-no verdict line}"
exit "$status"
