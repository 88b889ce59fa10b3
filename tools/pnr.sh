#!/usr/bin/env bash
# =============================================================================
# pnr.sh : runs the OpenROAD flow with laypnr on a netlist
# =============================================================================
# Arguments: build folder, netlist, flow target (finish by default). KME_DESIGN
# names the top level (kme_top by default).
set -euo pipefail
out_dir=$(realpath -m "${1:?build folder}")
netlist=$(realpath "${2:?netlist}")
target=${3:-finish}
root=$(pwd)
design=${KME_DESIGN:-kme_top}
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow folder}"
mkdir -p "$out_dir"
export TMPDIR=/tmp

# The flow redoes every stage on each call unless the copied netlist and SDC
# are marked old, so they are when they match the inputs.
results="$out_dir/results/asap7/$design/base"
keep=()
if cmp -s "$netlist" "$results/1_2_yosys.v" && cmp -s syn/kme.sdc "$results/1_2_yosys.sdc"; then
  keep=(-o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc")
fi

# laypnr takes the place of openroad in every stage of the flow
make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" \
  WORK_HOME="$out_dir" \
  KME_ROOT="$root" \
  KME_NETLIST="$netlist" \
  KME_DESIGN="$design" \
  OPENROAD_EXE="$(command -v laypnr)" \
  NUM_CORES="${NUM_CORES:-4}" \
  "${keep[@]}" "$target" 2>&1 | tee "$out_dir/flow.log"
status=${PIPESTATUS[0]}
if [ "$status" -ne 0 ]; then
  echo "layout flow failed with status $status"
  exit 1
fi
