#!/usr/bin/env bash
# usage: syn/top_timing.sh NETLIST PNR_DIR OUT_DIR
# Times tev_top at the slow and fast corners from a timing model of every routed unit
# in PNR_DIR/UNIT (syn/unit_models.tcl) and the glue logic of the make synth NETLIST
# (syn/top_timing.tcl), with the wire allowance on every net between units, every
# register at the common clock insertion delay (the clock pin of a routed unit ahead by
# the unit's own insertion delay, measured beside its model) and the skew allowance
# between units, and prints one row per corner and the clock latency of every unit.
# Fails when a layout, a model or its insertion delay is missing, an insertion delay
# exceeds the common one, a unit input that another unit drives is not timed, an
# endpoint is unconstrained, a summary is missing, or a slack is negative.
# PNR_TOP_SYNTH_UNITS=1 times the units without a layout from their synthesized
# netlists, to see the paths, and fails all the same. PNR_TOP_CLOCK_TARGET sets the
# common insertion delay for an experiment (2.0 ns).
set -euo pipefail
netlist=$1 pnr=$2 out=$3
repo=$(cd "$(dirname "$0")/.." && pwd)
base=ihp-sg13g2/tev/base
platform=${FLOW_HOME:?FLOW_HOME not set}/platforms/ihp-sg13g2
sram=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref/sg13g2_sram
units=${TOP_UNITS:?TOP_UNITS not set}
debug=${PNR_TOP_SYNTH_UNITS:-0}
# The 0.5 ns that the port budget leaves at each crossing holds 0.4 ns of wire and
# 0.1 ns of clock skew between units. The common clock insertion delay of the block
# is at least the largest insertion delay of a unit, and the skew allowance on hold
# is the 0.1 ns between the minimum delays of outputs and inputs in the unit
# constraints (doc/design.rst, Clock latency budget).
wire=0.4
target=${PNR_TOP_CLOCK_TARGET:-2.0} skew_setup=0.10 skew_hold=0.10
[[ -s $netlist ]] || { echo "pnr-top: no netlist $netlist"; exit 1; }
mkdir -p "$out/models"

# Liberty files of a corner for the macros named in a netlist.
corner_libs() {
  local corner=$1 file=$2 suffix macro libs
  case $corner in
    slow) libs=$platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib suffix=slow_1p08V_125C ;;
    fast) libs=$platform/lib/sg13g2_stdcell_fast_1p32V_m40C.lib suffix=fast_1p32V_m55C ;;
  esac
  for macro in $(grep -o 'RM_IHPSG13_[A-Za-z0-9_]*' "$file" | sort -u || true); do
    [[ -f $sram/lib/${macro}_$suffix.lib ]] || { echo "pnr-top: no $corner library for $macro" >&2; return 1; }
    libs="$libs $sram/lib/${macro}_$suffix.lib"
  done
  echo "$libs"
}

# MODELS
# The two corners of a unit are written side by side.
status=0
modeled=() synthesized=()
for unit in $units; do
  results=$pnr/$unit/results/$base missing=
  for file in 6_final.odb 6_final.sdc 6_final.spef 6_final.v; do
    [[ -s $results/$file ]] || missing="$missing $file"
  done
  if [[ -n $missing ]]; then
    echo "pnr-top: $unit has no layout in $pnr/$unit (no$missing)"
    synthesized+=("$unit")
    status=1
    continue
  fi
  pids=()
  for corner in slow fast; do
    model=$out/models/${unit}_$corner.lib
    rm -f "$model" "$model.min" "$model.clock"
    MODEL_LIBS=$(corner_libs $corner "$results/6_final.v") MODEL_ODB=$results/6_final.odb \
      MODEL_SDC=$results/6_final.sdc MODEL_SPEF=$results/6_final.spef MODEL_UNIT=$unit \
      MODEL_CORNER=$corner MODEL_OUT=$model \
      openroad -no_init -no_splash -exit "$repo/syn/unit_models.tcl" >"$out/models/${unit}_$corner.log" 2>&1 &
    pids+=($!)
  done
  written=1
  for corner in slow fast; do
    model=$out/models/${unit}_$corner.lib log=$out/models/${unit}_$corner.log
    if ! wait "${pids[0]}"; then
      echo "pnr-top: OpenROAD failed on the $corner model of $unit, see $log"
      written=0
    elif grep -q '^\[ERROR' "$log" || ! grep -q "^  cell (\"$unit\")" "$model" 2>/dev/null \
         || ! grep -q "^MODEL $unit $corner earliest outputs written" "$log" \
         || ! grep -q "^insertion [0-9.]* " "$model.clock" 2>/dev/null; then
      echo "pnr-top: no $corner model of $unit, see $log"
      written=0
    fi
    pids=("${pids[@]:1}")
  done
  if ((written)); then
    modeled+=("$unit")
  else
    synthesized+=("$unit")
    status=1
  fi
done
if ((status != 0)) && [[ $debug != 1 || ${#synthesized[@]} -eq 0 ]]; then
  echo "pnr-top: not timed, since a unit has no layout or no model"
  exit 1
fi

# NETLIST
# Every instance of a routed unit, wherever it sits, links to the model of its unit
# instead of its synthesized module. The unit modules stay in the file unused.
pattern=$(IFS='|'; echo "${modeled[*]}")
if ((${#modeled[@]} > 0)); then
  sed -E "s/^(\s+)\\\\($pattern)\\\$[^ ]*( +)/\1\2\3/" "$netlist" >"$out/tev_top.v"
else
  cp "$netlist" "$out/tev_top.v"
fi
for unit in "${modeled[@]}"; do
  grep -Eq "^\s+$unit\s" "$out/tev_top.v" || { echo "pnr-top: no instance of $unit in $netlist"; exit 1; }
  if grep -Eq "^module \\\\?$unit[ (]" "$out/tev_top.v"; then
    echo "pnr-top: $netlist defines a module $unit, which would hide its model"
    exit 1
  fi
done

# CORNERS
for corner in slow fast; do
  libs=$(corner_libs $corner "$netlist")
  for unit in "${modeled[@]}"; do
    libs="$libs $out/models/${unit}_$corner.lib"
  done
  log=$out/top_$corner.log
  TOP_CORNER=$corner TOP_OUT=$out TOP_LIBS=$libs TOP_NETLIST=$out/tev_top.v TOP_MODELS=$out/models \
    TOP_UNITS=$units TOP_SYNTHESIZED="${synthesized[*]}" TOP_WIRE=$wire DESIGN_NAME=tev_top \
    TOP_TARGET=$target TOP_SKEW_SETUP=$skew_setup TOP_SKEW_HOLD=$skew_hold \
    SDC_FILE=$repo/syn/constraint.sdc \
    sta -no_init -no_splash -exit "$repo/syn/top_timing.tcl" >"$log" 2>&1 || {
    echo "pnr-top: OpenSTA failed at the $corner corner, see $log"
    status=1
  }
  if grep -Eqi '^Error|^Warning[^:]*: .*(not found|unknown|undefined|black box)' "$log"; then
    echo "pnr-top: OpenSTA reported an error or an unlinked pin at the $corner corner, see $log"
    status=1
  fi
done

# SUMMARY
printf '%-6s %26s %26s %9s %8s %5s %8s\n' corner "setup" "hold" between unconstr open sign-off
for corner in slow fast; do
  log=$out/top_$corner.log timing=() between=() row=met
  for check in setup hold; do
    line=$(grep -E "^TOP $corner $check worst_slack -?[0-9.]+ ns tns -?[0-9.]+ ns failing_endpoints [0-9]+ between_units [0-9]+$" \
      "$log" 2>/dev/null || true)
    if [[ -z $line || $(wc -l <<<"$line") -ne 1 ]]; then
      echo "pnr-top: no $check summary at the $corner corner, see $log"
      status=1
      continue 2
    fi
    read -r _ _ _ _ worst _ _ tns _ _ failing _ crossing <<<"$line"
    if { [[ $worst == -* ]] && ((failing == 0)); } || { [[ $worst != -* ]] && ((failing > 0)); }; then
      echo "pnr-top: $check at the $corner corner has worst slack $worst and $failing failing endpoints"
      status=1
    fi
    timing+=("$worst/$tns/$failing")
    between+=("$crossing")
  done
  line=$(grep -E "^TOP $corner unconstrained_endpoints [0-9]+ open_unit_inputs [0-9]+$" "$log" || true)
  if [[ -z $line ]]; then
    echo "pnr-top: no check of unconstrained paths at the $corner corner, see $log"
    status=1
    continue
  fi
  read -r _ _ _ unconstrained _ open <<<"$line"
  grep -Eq "^TOP $corner wire_allowance [1-9][0-9]* loads$" "$log" \
    || { echo "pnr-top: no wire allowance at the $corner corner, see $log"; status=1; row=missed; }
  grep -Eq "^TOP $corner clock_target " "$log" \
    || { echo "pnr-top: no clock latency at the $corner corner, see $log"; status=1; row=missed; }
  grep -Eq "^TOP $corner earliest_arcs [0-9]+$" "$log" \
    || { echo "pnr-top: no earliest output delays at the $corner corner, see $log"; status=1; row=missed; }
  [[ "${timing[*]}" != *-* && $unconstrained -eq 0 && $open -eq 0 && ${#synthesized[@]} -eq 0 ]] || row=missed
  [[ $row == met ]] || status=1
  printf '%-6s %26s %26s %9s %8s %5s %8s\n' "$corner" "${timing[@]}" "${between[0]}/${between[1]}" \
    "$unconstrained" "$open" "$row"
done
echo "(slack: worst ns / total negative ns / failing endpoints; between: failing setup / hold endpoints"
echo " on paths between units; unconstr: unconstrained endpoints; open: unit inputs without an arc)"

# CLOCK LATENCY
# The insertion delay of each routed unit and the latency of its clock pin, which
# together make the common insertion delay, and where the other registers are clocked.
echo
printf 'clock: common insertion %.2f ns, skew allowance %.2f ns setup, %.2f ns hold\n' \
  "$target" "$skew_setup" "$skew_hold"
printf '%-18s %22s %22s\n' unit "slow insertion / pin" "fast insertion / pin"
for unit in "${modeled[@]}"; do
  row=()
  for corner in slow fast; do
    read -r insertion pin < <(awk -v u="$unit" '$1 == "TOP" && $3 == "clock" && $4 == u { print $6, $9 }' \
      "$out/top_$corner.log" 2>/dev/null) || true
    row+=("${insertion:--} / ${pin:--}")
  done
  printf '%-18s %22s %22s\n' "$unit" "${row[@]}"
done
for corner in slow fast; do
  awk -v c="$corner" '$1 == "TOP" && $2 == c && $3 == "clock" && $5 == "registers" {
    printf "%s: %s registers of %s clocked at %s to %s ns\n", c, $6, $4, $8, $10 }' "$out/top_$corner.log" 2>/dev/null
done
echo "(ns; the pin sees the clock at the common insertion less the unit's own insertion)"
if ((${#synthesized[@]} > 0)); then
  echo "pnr-top: timed from synthesized netlists, no sign-off: ${synthesized[*]}"
fi
echo "pnr-top: worst paths and their crossings in $out/{setup,hold}_crossings_{slow,fast}.txt"
exit $status
