#!/usr/bin/env bash
# Synthesize one top with the OpenROAD flow and report timing at both corners.
# Usage: syn/run_syn.sh [hb_top|hb_eng] [build folder]
# FLOW_VARIANT=shared with hb_top leaves the engines as black boxes.
set -euo pipefail

top=${1:-hb_top}
build=$(mkdir -p "${2:-build/syn}" && cd "${2:-build/syn}" && pwd)
syn_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
variant=${FLOW_VARIANT:-base}

: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
: "${PDK_ROOT:?PDK_ROOT must point to the PDK install}"
test -f "$syn_dir/../rtl/$top.f" || { echo "syn: build list rtl/$top.f is missing"; exit 1; }

# abc in the flow hangs on a long temporary path
export TMPDIR=/tmp

flow=(make -C "$FLOW_HOME" --no-print-directory
  DESIGN_CONFIG="$syn_dir/config.mk"
  DESIGN_NAME="$top"
  WORK_HOME="$build"
  FLOW_VARIANT="$variant"
  NUM_CORES="${NUM_CORES:-4}")

echo "syn: synthesis of $top in $build"
"${flow[@]}" synth

echo "syn: timing of $top"
"${flow[@]}" run RUN_SCRIPT="$syn_dir/report_timing.tcl" RUN_LOG_NAME_STEM=hb_timing

report="$build/reports/ihp-sg13g2/$top/$variant/hb_timing.rpt"
test -s "$report" || { echo "syn: timing report $report is missing"; exit 1; }
echo "syn: report in $report"
