#!/usr/bin/env bash
# Layout of one block with the OpenROAD flow (run_pnr.sh BLOCK WORK_DIR)
set -euo pipefail

block=${1:?block}
work=$(mkdir -p "${2:?work folder}" && cd "$2" && pwd)
syn_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)

: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
: "${PDK_ROOT:?PDK_ROOT must point to the PDK install}"
test -f "$FLOW_HOME/Makefile" || { echo "pnr: no flow Makefile in $FLOW_HOME"; exit 1; }

# abc in the flow hangs on a long temporary path
export TMPDIR=/tmp

flow=(make -C "$FLOW_HOME" --no-print-directory
  DESIGN_CONFIG="$syn_dir/config.mk"
  DESIGN_NAME="$block"
  WORK_HOME="$work"
  FLOW_VARIANT=base
  NUM_CORES="${NUM_CORES:-3}")

reports="$work/reports/ihp-sg13g2/$block/base"

# Timing after clock tree synthesis and after global routing is reported as
# each stage ends, so that a layout stopped in detailed routing still leaves
# figures. The flow skips a stage whose result is newer than its inputs.
for stage in synth floorplan place cts grt route finish; do
  echo "pnr: $stage of $block in $work"
  # hold margin of the later repairs (syn/config.mk)
  if [ "$stage" = grt ]; then
    flow+=(HB_LATE_REPAIR=1)
  fi
  "${flow[@]}" "$stage"
  case $stage in
    cts | grt)
      echo "pnr: $stage timing and power of $block"
      HB_STAGE=$stage "${flow[@]}" run RUN_SCRIPT="$syn_dir/report_timing.tcl" \
        RUN_LOG_NAME_STEM="hb_timing_$stage"
      ;;
  esac
  # netlists for a gate-level test before routing ends
  case $stage in
    cts) "${flow[@]}" 4_cts.odb.v ;;
    grt) "${flow[@]}" 5_1_grt.odb.v ;;
  esac
done

echo "pnr: routed timing, power and checks of $block"
HB_STAGE=route "${flow[@]}" run RUN_SCRIPT="$syn_dir/report_timing.tcl" \
  RUN_LOG_NAME_STEM="hb_timing_route"
"${flow[@]}" elapsed > "$reports/hb_elapsed.txt"

for report in hb_timing_route.rpt hb_metrics_route.txt 5_route_drc.rpt; do
  test -f "$reports/$report" || { echo "pnr: report $reports/$report is missing"; exit 1; }
done
grep -q "^all complete 1$" "$reports/hb_metrics_route.txt" \
  || { echo "pnr: $reports/hb_metrics_route.txt is incomplete"; exit 1; }
echo "pnr: reports in $reports"
