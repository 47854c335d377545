#!/usr/bin/env bash
# One top through synthesis or placement (run_syn.sh TOP WORK_DIR [synth|place])
set -euo pipefail

top=${1:?top module}
work=$(mkdir -p "${2:?work folder}" && cd "$2" && pwd)
stage=${3:-synth}
syn_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
variant=${FLOW_VARIANT:-base}

: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
: "${PDK_ROOT:?PDK_ROOT must point to the PDK install}"
test -f "$FLOW_HOME/Makefile" || { echo "syn: no flow Makefile in $FLOW_HOME"; exit 1; }
case $stage in
  synth | place) ;;
  *) echo "syn: stage must be synth or place, not $stage"; exit 1 ;;
esac

# abc in the flow hangs on a long temporary path
export TMPDIR=/tmp

flow=(make -C "$FLOW_HOME" --no-print-directory
  DESIGN_CONFIG="$syn_dir/config.mk"
  DESIGN_NAME="$top"
  WORK_HOME="$work"
  FLOW_VARIANT="$variant"
  NUM_CORES="${NUM_CORES:-4}")

echo "syn: $stage of $top ($variant) in $work"
"${flow[@]}" "$stage"

reports="$work/reports/ihp-sg13g2/$top/$variant"
results="$work/results/ihp-sg13g2/$top/$variant"
case $stage in
  synth) odb="$results/1_synth.odb" ;;
  place) odb="$results/3_place.odb" ;;
esac
metrics="$reports/hb_metrics_$stage.txt"

# The buffered view of a whole engine takes about 20 minutes, so a report
# newer than its netlist and scripts is kept.
if [ -s "$metrics" ] && grep -q "^all complete 1$" "$metrics" \
  && [ "$metrics" -nt "$odb" ] && [ "$metrics" -nt "$syn_dir/report_timing.tcl" ] \
  && [ "$metrics" -nt "$syn_dir/constraint.sdc" ]; then
  echo "syn: timing of $top ($variant) after $stage is up to date"
else
  echo "syn: timing of $top ($variant) after $stage"
  HB_STAGE="$stage" "${flow[@]}" run RUN_SCRIPT="$syn_dir/report_timing.tcl" \
    RUN_LOG_NAME_STEM="hb_timing_$stage"
fi

for report in "$reports/hb_timing_$stage.rpt" "$reports/hb_metrics_$stage.txt"; do
  test -s "$report" || { echo "syn: report $report is missing"; exit 1; }
done
grep -q "^all complete 1$" "$metrics" || { echo "syn: $metrics is incomplete"; exit 1; }
echo "syn: reports in $reports"
