#!/usr/bin/env bash
# =============================================================================
# equiv.sh : proves the netlists of the engine equal to the RTL
# =============================================================================
# Arguments: build folder, netlist of make synth, routed netlist (optional).
set -euo pipefail
build=$(realpath -m "${1:?build folder}")
synth_netlist=${2:?netlist of make synth}
routed=${3:-}
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow folder}"
export TMPDIR=/tmp

[ -f "$synth_netlist" ] || { echo "netlist $synth_netlist not found: run make synth"; exit 1; }
if [ -n "$routed" ] && [ ! -f "$routed" ]; then
  echo "routed netlist $routed not found"
  exit 1
fi

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------
# One proof of the flat netlist against the RTL gave no answer, so a second
# synthesis keeps these units in place and each is proved on its own.
top_units="kme_regs kme_job_ctrl kme_fetch kme_window kme_cur_buf kme_pred kme_results kme_search"
search_units="kme_reuse kme_sad_array"
tree="kme_top:${top_units// /,} kme_search:${search_units// /,}"
for unit in $top_units $search_units; do
  [ "$unit" = kme_search ] || tree+=" $unit"
done

mkdir -p "$build/units_synth"
summary=$build/summary.txt
: > "$summary"
status=0

start=$(date +%s)
gatesyn tools/synth.tcl "$build/units_synth" rtl/kme.f kme_top "$top_units $search_units" \
  > "$build/units_synth.log" 2>&1 || { tail -20 "$build/units_synth.log"; echo "synthesis by units failed"; exit 1; }
echo "synthesis by units: $(( $(date +%s) - start )) s" | tee -a "$summary"

start=$(date +%s)
python3 tools/eqcheck_units.py --netlist "$build/units_synth/kme_top.v" --work "$build/units" \
  --units "$tree" --jobs "${EQ_JOBS:-3}" --threads "${EQ_THREADS:-1}" | tee -a "$summary" || status=1
echo "units: $(( $(date +%s) - start )) s" | tee -a "$summary"

# -----------------------------------------------------------------------------
# Flat and routed netlists
# -----------------------------------------------------------------------------
bash tools/eqcheck_pair.sh "$build/synth" "$build/units_synth/kme_top.v" "$synth_netlist" \
  | tee -a "$summary" || status=1
if [ -n "$routed" ]; then
  bash tools/eqcheck_pair.sh "$build/routed" "$synth_netlist" "$routed" | tee -a "$summary" || status=1
fi

if [ "$status" -eq 0 ]; then
  echo "equivalence check: every step proved" | tee -a "$summary"
else
  echo "equivalence check: not proved, see $summary" | tee -a "$summary"
fi
exit "$status"
