#!/usr/bin/env bash
# usage: dv/gls/run.sh NETLIST OUT_DIR
# Gate-level simulation of the synthesized netlist with the PDK's cell and SRAM models:
# the reset test in Icarus Verilog (four-state, from X), then top_smoke and top_reset_traffic
# of the top-level testbench in Verilator, which has random initial values in place of X.
set -euo pipefail
netlist=$1 out=$2
cd "$(dirname "$0")/../.."
pdk=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref
cells=$pdk/sg13g2_stdcell/verilog
srams=$pdk/sg13g2_sram/verilog
[[ -s $netlist ]] || { echo "gls: no netlist $netlist"; exit 1; }
[[ -s $cells/sg13g2_stdcell.v && -s $cells/sg13g2_udp.v ]] || { echo "gls: no cell models in $cells"; exit 1; }
for tool in iverilog vvp verilator; do
  command -v $tool >/dev/null || { echo "gls: $tool is not installed"; exit 1; }
done
mkdir -p "$out"

# NETLIST AND MODELS
# The netlist's top is renamed so that the port wrapper can take the name tev_top.
sed 's/^module tev_top(/module tev_top_gates(/' "$netlist" >"$out/netlist.v"
grep -q '^module tev_top_gates(' "$out/netlist.v" || { echo "gls: no module tev_top in $netlist"; exit 1; }
models=()
for macro in $(grep -o 'RM_IHPSG13_[A-Za-z0-9_]*' "$netlist" | sort -u); do
  [[ -s $srams/$macro.v ]] || { echo "gls: no model for $macro"; exit 1; }
  models+=("$srams/$macro.v")
done
((${#models[@]} > 0)) || { echo "gls: no SRAM macro in $netlist"; exit 1; }
models+=("$srams/RM_IHPSG13_1P_core_behavioral_bm_bist.v" "$srams/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v")

# Verilator ignores specify blocks, so the delayed copies of clock, data and reset that
# $setuphold drives would stay constant. Its copy of the cell models uses the pins instead.
sed -E 's/\bdelayed_([A-Z_]+)\b/\1/g' "$cells/sg13g2_stdcell.v" >"$out/sg13g2_stdcell_verilator.v"

status=0

# RESET FROM X IN ICARUS
log=$out/gls_reset.log
if iverilog -g2012 -gno-specify -DFUNCTIONAL -s tb_gls_reset -o "$out/gls_reset.vvp" \
  dv/gls/tb_gls_reset.sv "$out/netlist.v" "$cells/sg13g2_stdcell.v" "$cells/sg13g2_udp.v" \
  "${models[@]}" >"$out/gls_reset_build.log" 2>&1; then
  if grep -i "warning: port .* width\|padding\|truncat" "$out/gls_reset_build.log"; then
    echo "gls: port widths of the netlist differ from the reset test, see $out/gls_reset_build.log"
    status=1
  fi
  timeout 3600 vvp -n "$out/gls_reset.vvp" >"$log" 2>&1 || true
else
  echo "build error" >"$log"
fi
if grep -q '^PASS gls_reset$' "$log"; then
  echo "PASS gls_reset (Icarus)"
else
  echo "FAIL gls_reset (Icarus), see $log"
  status=1
fi

# TOP-LEVEL TESTS IN VERILATOR
# The gate-level model is about 300 MB of C++, which compiles in reasonable time only
# without optimization.
grep -v '^-f rtl/tev.f$' dv/top/top.f >"$out/top_tb.f"
if timeout 14400 verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O1 \
  --x-assign unique --x-initial unique --build-jobs "${GLS_JOBS:-1}" -DFUNCTIONAL \
  -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
  --top-module tb_top --Mdir "$out/tb_top" -f dv/gls/gls.f -f "$out/top_tb.f" \
  "$out/netlist.v" "$out/sg13g2_stdcell_verilator.v" "$cells/sg13g2_udp.v" "${models[@]}" \
  >"$out/tb_top_build.log" 2>&1; then
  for test in "top_smoke 1" "top_reset_traffic 1"; do
    read -r name seed <<<"$test"
    log=$out/$name.log
    timeout 7200 "$out/tb_top/Vtb_top" +TEST="$name" +TEST_NAME="gls_$name" +SEED="$seed" \
      +verilator+rand+reset+2 +verilator+seed+"$seed" >"$log" 2>&1 || true
    if grep -q "^PASS gls_$name\$" "$log"; then
      echo "PASS gls_$name (Verilator)"
    else
      echo "FAIL gls_$name (Verilator), see $log"
      status=1
    fi
  done
else
  echo "FAIL Verilator build of the gate-level testbench, see $out/tb_top_build.log"
  status=1
fi
exit $status
