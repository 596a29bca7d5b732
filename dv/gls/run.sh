#!/usr/bin/env bash
# usage: dv/gls/run.sh NETLIST OUT_DIR
# Gate-level simulation of the synthesized netlist with the PDK's cell and SRAM models:
# the reset test in Icarus Verilog (four-state, from X), the cell test in both simulators,
# then top_smoke and top_reset_traffic of the top-level testbench in Verilator, which has
# random initial values in place of X.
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
# Verilator also turns a sequential primitive into blocking assignments, so flops on one
# clock race. The copy therefore replaces the flop and latch primitives with the modules
# of dv/gls/ihp_state_models.sv, and a netlist cell with any other sequential primitive
# stops the run.
sed -E -e 's/\bdelayed_([A-Z_]+)\b/\1/g' \
  -e 's/^(\s*)ihp_dff_r \(/\1ihp_dff_r_model u_state (/' \
  -e 's/^(\s*)ihp_latch \(/\1ihp_latch_model u_state (/' \
  "$cells/sg13g2_stdcell.v" >"$out/sg13g2_stdcell_verilator.v"
grep -o '^ *sg13g2_[a-z0-9_]* ' "$netlist" | sort -u >"$out/cells_used.txt"
awk 'NR == FNR { used[$1] = 1; next }
  /^module / { name = $2; sub(/[ (].*/, "", name) }
  /^[ \t]*ihp_(dff|latch)[a-z0-9_]* *\(/ && used[name] { print name; bad = 1 }
  END { exit bad }' "$out/cells_used.txt" "$out/sg13g2_stdcell_verilator.v" >"$out/cells_unmodelled.txt" || {
  echo "gls: cells with a sequential primitive that has no Verilator stand-in: $(cat "$out/cells_unmodelled.txt")"
  exit 1
}

status=0

# Runs a step with a time limit, records its log and wall time, and passes it only if
# it exits 0 and prints its PASS line.
check_run() {
  local name=$1 label=$2 limit=$3 log=$4 rc=0 start=$SECONDS
  shift 4
  timeout "$limit" "$@" >"$log" 2>&1 </dev/null || rc=$?
  if ((rc == 0)) && grep -q "^PASS $name\$" "$log"; then
    echo "PASS $name ($label, $((SECONDS - start)) s)"
  else
    echo "FAIL $name ($label, exit $rc, $((SECONDS - start)) s), see $log"
    status=1
  fi
}

# RESET FROM X IN ICARUS
if iverilog -g2012 -gno-specify -DFUNCTIONAL -s tb_gls_reset -o "$out/gls_reset.vvp" \
  dv/gls/tb_gls_reset.sv "$out/netlist.v" "$cells/sg13g2_stdcell.v" "$cells/sg13g2_udp.v" \
  "${models[@]}" >"$out/gls_reset_build.log" 2>&1; then
  if grep -i "warning: port .* width\|padding\|truncat" "$out/gls_reset_build.log"; then
    echo "gls: port widths of the netlist differ from the reset test, see $out/gls_reset_build.log"
    status=1
  fi
  check_run gls_reset Icarus 3600 "$out/gls_reset.log" vvp -n "$out/gls_reset.vvp"
else
  echo "FAIL gls_reset (Icarus build), see $out/gls_reset_build.log"
  status=1
fi

# CELL MODELS
# The same cell test runs in Icarus on the PDK's models and in Verilator on its copy.
if iverilog -g2012 -gno-specify -s tb_gls_cells -o "$out/gls_cells.vvp" dv/gls/tb_gls_cells.sv \
  "$cells/sg13g2_stdcell.v" "$cells/sg13g2_udp.v" >"$out/gls_cells_icarus_build.log" 2>&1; then
  check_run gls_cells Icarus 600 "$out/gls_cells_icarus.log" vvp -n "$out/gls_cells.vvp"
else
  echo "FAIL gls_cells (Icarus build), see $out/gls_cells_icarus_build.log"
  status=1
fi
if timeout 1200 verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --top-module tb_gls_cells --Mdir "$out/tb_gls_cells" \
  dv/gls/tb_gls_cells.sv dv/gls/ihp_state_models.sv "$out/sg13g2_stdcell_verilator.v" \
  "$cells/sg13g2_udp.v" >"$out/gls_cells_verilator_build.log" 2>&1 </dev/null; then
  check_run gls_cells Verilator 600 "$out/gls_cells_verilator.log" \
    "$out/tb_gls_cells/Vtb_gls_cells" +verilator+rand+reset+2 +verilator+seed+1
else
  echo "FAIL gls_cells (Verilator build), see $out/gls_cells_verilator_build.log"
  status=1
fi

# TOP-LEVEL TESTS IN VERILATOR
# The gate-level model is about 160 MB of C++, which compiles in reasonable time only
# without optimization. A test takes seconds, and the limit lets the testbench's own
# watchdog end a hung test first.
grep -v '^-f rtl/tev.f$' dv/top/top.f >"$out/top_tb.f"
start=$SECONDS
if timeout 14400 verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O1 \
  --x-assign unique --x-initial unique --build-jobs "${GLS_JOBS:-1}" -DFUNCTIONAL \
  -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
  --top-module tb_top --Mdir "$out/tb_top" -f dv/gls/gls.f -f "$out/top_tb.f" \
  dv/gls/ihp_state_models.sv "$out/netlist.v" "$out/sg13g2_stdcell_verilator.v" \
  "$cells/sg13g2_udp.v" "${models[@]}" >"$out/tb_top_build.log" 2>&1 </dev/null; then
  echo "built the gate-level top-level testbench in $((SECONDS - start)) s"
  for test in "top_smoke 1" "top_reset_traffic 1"; do
    read -r name seed <<<"$test"
    check_run "gls_$name" Verilator 1800 "$out/$name.log" \
      "$out/tb_top/Vtb_top" +TEST="$name" +TEST_NAME="gls_$name" +SEED="$seed" \
      +verilator+rand+reset+2 +verilator+seed+"$seed"
  done
else
  echo "FAIL Verilator build of the gate-level testbench, see $out/tb_top_build.log"
  status=1
fi
exit $status
