#!/usr/bin/env bash
# usage: syn/pnr_report.sh WORK_HOME [cts]
# Prints the last stage of the layout in WORK_HOME and, after the final report, the die and
# core area, utilization, setup and hold slack at the slow and fast corners with extracted
# parasitics, the detailed-route DRC count and the power at each corner. With cts it prints
# the same figures after clock-tree synthesis, with placement parasitics and without the DRC
# count, for a layout that stopped later. Fails on a missing report or section.
set -euo pipefail
work=${1:?usage: syn/pnr_report.sh WORK_HOME [cts]}
stage=${2:-final}
[[ $stage == final || $stage == cts ]] || { echo "usage: syn/pnr_report.sh WORK_HOME [cts]"; exit 2; }
repo=$(cd "$(dirname "$0")/.." && pwd)
base=ihp-sg13g2/tev/base
results=$work/results/$base logs=$work/logs/$base reports=$work/reports/$base
platform=${FLOW_HOME:?FLOW_HOME not set}/platforms/ihp-sg13g2
sram=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref/sg13g2_sram
out=$work/pnr_report_$stage
[[ -d $logs ]] || { echo "pnr_report: no layout logs in $logs"; exit 1; }

# STAGE
last=$(find "$logs" -maxdepth 1 -name '[1-6]_*.log' ! -name '*.tmp.log' -printf '%f\n' | sort -V | tail -1)
running=$(find "$logs" -maxdepth 1 -name '*.tmp.log' -printf '%f\n' | sort -V | tail -1)
echo "last finished step: ${last:-none}${running:+, running or stopped in: $running}"
if [[ $stage == final ]]; then
  odb=$results/6_final.odb sdc=$results/6_final.sdc spef=$results/6_final.spef netlist=$results/6_final.v
  for file in "$odb" "$sdc" "$spef" "$netlist" "$logs/5_2_route.log" "$logs/6_report.log"; do
    [[ -s $file ]] || { echo "pnr_report: no $file, the layout has not reached the final report"; exit 1; }
  done
else
  odb=$results/4_cts.odb sdc=$results/4_cts.sdc spef='' netlist=$results/1_2_yosys.v
  for file in "$odb" "$sdc" "$netlist" "$logs/4_1_cts.log"; do
    [[ -s $file ]] || { echo "pnr_report: no $file, the layout has not finished clock-tree synthesis"; exit 1; }
  done
  echo "figures after clock-tree synthesis, with placement parasitics"
fi

# DRC
if [[ $stage == final ]]; then
  drc=$(grep -o 'Number of violations = [0-9]*' "$logs/5_2_route.log" | tail -1 | awk '{print $NF}')
  [[ -n $drc ]] || { echo "pnr_report: no violation count in $logs/5_2_route.log"; exit 1; }
else
  drc='not routed'
fi

# TIMING, AREA AND POWER
mkdir -p "$out"
macros=$(grep -o 'RM_IHPSG13_[A-Za-z0-9_]*' "$netlist" | sort -u)
slow=$platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib fast=$platform/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
for macro in $macros; do
  slow="$slow $sram/lib/${macro}_slow_1p08V_125C.lib" fast="$fast $sram/lib/${macro}_fast_1p32V_m55C.lib"
done
PNR_LIBS_SLOW=$slow PNR_LIBS_FAST=$fast PNR_ODB=$odb PNR_SDC=$sdc PNR_SPEF=$spef PNR_OUT=$out \
  openroad -no_init -no_splash -exit "$repo/syn/pnr_report.tcl" >"$out/pnr_report.log" 2>&1 || {
  echo "pnr_report: OpenROAD failed, see $out/pnr_report.log"
  exit 1
}
log=$out/pnr_report.log
read -r _ _ die_x0 die_y0 die_x1 die_y1 < <(grep '^PNR die_area ' "$log") || { echo "pnr_report: no die area"; exit 1; }
read -r _ _ core_x0 core_y0 core_x1 core_y1 < <(grep '^PNR core_area ' "$log") || { echo "pnr_report: no core area"; exit 1; }
utilization=$(sed -n 's/^Design area \([0-9.]*\) um^2 \([0-9.]*\)% utilization.*/\1 um2, \2 %/p' "$log" | tail -1)
[[ -n $utilization ]] || { echo "pnr_report: no design area"; exit 1; }
awk -v x0="$die_x0" -v y0="$die_y0" -v x1="$die_x1" -v y1="$die_y1" \
  'BEGIN { printf "die %.1f x %.1f um (%.3f mm2)\n", x1 - x0, y1 - y0, (x1 - x0) * (y1 - y0) / 1e6 }'
awk -v x0="$core_x0" -v y0="$core_y0" -v x1="$core_x1" -v y1="$core_y1" \
  'BEGIN { printf "core %.1f x %.1f um (%.3f mm2)\n", x1 - x0, y1 - y0, (x1 - x0) * (y1 - y0) / 1e6 }'
echo "cell area and core utilization: $utilization"
echo "detailed-route DRC violations: $drc"

status=0
printf '%-6s %-6s %12s %12s %18s %14s\n' corner check "worst (ns)" "tns (ns)" "failing endpoints" "power (W)"
for corner in slow fast; do
  power=$(awk '$1 == "Total" && NF >= 5 { print $5; exit }' "$out/power_$corner.rpt" 2>/dev/null || true)
  [[ -n $power ]] || { echo "pnr_report: no power total at the $corner corner"; status=1; }
  for check in setup hold; do
    line=$(grep -E "^PNR $corner $check worst_slack -?[0-9.]+ ns tns -?[0-9.]+ ns failing_endpoints [0-9]+$" "$log" || true)
    if [[ -z $line || $(wc -l <<<"$line") -ne 1 ]]; then
      echo "pnr_report: no $check summary at the $corner corner, see $log"
      status=1
      continue
    fi
    read -r _ _ _ _ worst _ _ tns _ _ failing <<<"$line"
    printf '%-6s %-6s %12s %12s %18s %14s\n' "$corner" "$check" "$worst" "$tns" "$failing" "${power:-}"
  done
done
exit $status
