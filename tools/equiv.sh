#!/usr/bin/env bash
# =============================================================================
# equiv.sh : proves the netlists of the engine equal to the RTL
# =============================================================================
# Arguments: --top kme_frac_top (optional, kme_top by default), build folder,
# netlist of synthesis, routed netlist (optional).
set -euo pipefail
top=kme_top
if [ "${1:-}" = --top ]; then
  top=${2:?top module}
  shift 2
fi
build=$(realpath -m "${1:?build folder}")
synth_netlist=${2:?netlist of make synth}
routed=${3:-}
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow folder}"
export TMPDIR=/tmp

[ -f "$synth_netlist" ] || { echo "netlist $synth_netlist not found: run synthesis first"; exit 1; }
if [ -n "$routed" ] && [ ! -f "$routed" ]; then
  echo "routed netlist $routed not found"
  exit 1
fi

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------
# One proof of the flat netlist against the RTL gave no answer, so a second
# synthesis keeps these units in place and each is proved on its own.
case "$top" in
  kme_top)
    file_list=rtl/kme.f
    top_units="kme_regs kme_job_ctrl kme_fetch kme_window kme_cur_buf kme_pred kme_results kme_search"
    inner=kme_search
    inner_units="kme_reuse kme_sad_array"
    params=""
    open_pins=""
    ;;
  kme_frac_top)
    file_list=rtl/kme_frac.f
    top_units="kme_frac_regs kme_job_ctrl kme_frac_input kme_fetch kme_window kme_cur_buf kme_frac_seq"
    top_units+=" kme_frac_lane kme_frac_bi kme_frac_results"
    inner=""
    inner_units=""
    # Synthesis keeps each of these under its plain name, so the reference
    # needs the values that kme_frac_top gives them.
    params="kme_fetch:FIELD=0"
    params+=" kme_job_ctrl:JOB_W=\`KME_FJOB_W,TAG_LSB=\`KME_FJ_TAG_LSB,WIDTH_LSB=\`KME_FJ_WIDTH_LSB"
    params+=",HEIGHT_LSB=\`KME_FJ_HEIGHT_LSB"
    # The top leaves the fetch engine's field inputs open, which FIELD = 0
    # does not read, and synthesis ties them low.
    open_pins="kme_frac_top"
    ;;
  *)
    echo "no unit list for top $top"
    exit 1
    ;;
esac
tree="$top:${top_units// /,}"
[ -z "$inner" ] || tree+=" $inner:${inner_units// /,}"
for unit in $top_units $inner_units; do
  [ "$unit" = "$inner" ] || tree+=" $unit"
done

mkdir -p "$build/units_synth"
summary=$build/summary.txt
: > "$summary"
status=0

start=$(date +%s)
gatesyn tools/synth.tcl "$build/units_synth" "$file_list" "$top" "$top_units $inner_units" \
  > "$build/units_synth.log" 2>&1 || { tail -20 "$build/units_synth.log"; echo "synthesis by units failed"; exit 1; }
echo "synthesis by units: $(( $(date +%s) - start )) s" | tee -a "$summary"

start=$(date +%s)
python3 tools/eqcheck_units.py --netlist "$build/units_synth/$top.v" --work "$build/units" \
  --units "$tree" --file-list "$file_list" --params "$params" --open-pins "$open_pins" \
  --jobs "${EQ_JOBS:-3}" --threads "${EQ_THREADS:-1}" | tee -a "$summary" || status=1
echo "units: $(( $(date +%s) - start )) s" | tee -a "$summary"

# -----------------------------------------------------------------------------
# Flat and routed netlists
# -----------------------------------------------------------------------------
bash tools/eqcheck_pair.sh "$build/synth" "$build/units_synth/$top.v" "$synth_netlist" "$top" \
  | tee -a "$summary" || status=1
if [ -n "$routed" ]; then
  bash tools/eqcheck_pair.sh "$build/routed" "$synth_netlist" "$routed" "$top" | tee -a "$summary" || status=1
fi

if [ "$status" -eq 0 ]; then
  echo "equivalence check: every step proved" | tee -a "$summary"
else
  echo "equivalence check: not proved, see $summary" | tee -a "$summary"
fi
exit "$status"
