#!/usr/bin/env bash
# Synthesis runs and summary of make synth (synth_all.sh WORK_DIR)
set -euo pipefail

work=$(mkdir -p "${1:?work folder}" && cd "$1" && pwd)
syn_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)

# Units small enough to place on this machine. The others are timed only
# inside the whole engine, before placement.
placed_units=${HB_PLACED_UNITS-hb_cnu}

: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
: "${PDK_ROOT:?PDK_ROOT must point to the PDK install}"
for tool in yosys openroad python3; do
  command -v "$tool" > /dev/null || { echo "synth: $tool is not installed"; exit 1; }
done

# The engine is by far the longest step (synthesis, then repair_design on
# over 500,000 cells), so it runs beside the shared part and the units.
echo "synth: engine in the background, log in $work/eng.log"
"$syn_dir/run_syn.sh" hb_eng "$work/eng" synth > "$work/eng.log" 2>&1 &
engine=$!

status=0
FLOW_VARIANT=shared HB_EXCLUDE_PATTERN='*u_eng/*' \
  "$syn_dir/run_syn.sh" hb_top "$work/shared" synth > "$work/shared.log" 2>&1 \
  || { echo "synth: shared part failed, see $work/shared.log"; status=1; }
for unit in $placed_units; do
  "$syn_dir/run_syn.sh" "$unit" "$work/$unit" place > "$work/$unit.log" 2>&1 \
    || { echo "synth: placement of $unit failed, see $work/$unit.log"; status=1; }
done
wait "$engine" || { echo "synth: engine failed, see $work/eng.log"; status=1; }
[ "$status" -eq 0 ] || exit 1

python3 "$syn_dir/summarize.py" "$work" --placed "$placed_units"
