#!/usr/bin/env bash
# usage: syn/sta.sh NETLIST OUT_DIR
# Times the synthesized netlist with OpenROAD at the slow and fast corners and prints the
# worst slack, total negative slack and failing endpoints of setup and hold at each.
# Fails if a corner cannot be timed or a summary line is missing.
set -euo pipefail
netlist=$1 out=$2
repo=$(cd "$(dirname "$0")/.." && pwd)
platform=${FLOW_HOME:?FLOW_HOME not set}/platforms/ihp-sg13g2
sram=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref/sg13g2_sram
[[ -s $netlist ]] || { echo "sta: no netlist $netlist"; exit 1; }
mkdir -p "$out"
macros=$(grep -o 'RM_IHPSG13_[A-Za-z0-9_]*' "$netlist" | sort -u || true)
lefs="$platform/lef/sg13g2_tech.lef $platform/lef/sg13g2_stdcell.lef"
for macro in $macros; do
  lefs="$lefs $sram/lef/$macro.lef"
done

# CORNERS
status=0
for corner in slow fast; do
  case $corner in
    slow) cells=$platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib suffix=slow_1p08V_125C ;;
    fast) cells=$platform/lib/sg13g2_stdcell_fast_1p32V_m40C.lib suffix=fast_1p32V_m55C ;;
  esac
  libs=$cells
  for macro in $macros; do
    [[ -f $sram/lib/${macro}_$suffix.lib ]] || { echo "sta: no $corner library for $macro"; exit 1; }
    libs="$libs $sram/lib/${macro}_$suffix.lib"
  done
  STA_CORNER=$corner STA_LEFS=$lefs STA_LIBS=$libs STA_NETLIST=$netlist STA_OUT=$out \
    DESIGN_NAME=${DESIGN_NAME:-tev_top} SDC_FILE=$repo/syn/constraint.sdc \
    PORT_BUDGET=$repo/syn/port_budget.txt \
    openroad -no_init -no_splash -exit "$repo/syn/sta.tcl" >"$out/sta_$corner.log" 2>&1 || {
    echo "sta: OpenROAD failed at the $corner corner, see $out/sta_$corner.log"
    status=1
  }
done

# SUMMARY
printf '%-6s %-6s %12s %12s %18s\n' corner check "worst (ns)" "tns (ns)" "failing endpoints"
for corner in slow fast; do
  for check in setup hold; do
    line=$(grep -E "^STA $corner $check worst_slack -?[0-9.]+ ns tns -?[0-9.]+ ns failing_endpoints [0-9]+$" \
      "$out/sta_$corner.log" 2>/dev/null || true)
    if [[ -z $line || $(wc -l <<<"$line") -ne 1 ]]; then
      echo "sta: no $check summary at the $corner corner, see $out/sta_$corner.log"
      status=1
      continue
    fi
    read -r _ _ _ _ worst _ _ tns _ _ failing <<<"$line"
    printf '%-6s %-6s %12s %12s %18s\n' "$corner" "$check" "$worst" "$tns" "$failing"
  done
done
exit $status
