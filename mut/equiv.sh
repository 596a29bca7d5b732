#!/usr/bin/env bash
# usage: mut/equiv.sh GOLD_DIR GATE_DIR FILE
# Proves with Yosys equivalence checking (equiv_simple, equiv_induct) that the
# module of FILE in GATE_DIR behaves like the one in GOLD_DIR. Exit 0 only on a
# complete proof.
set -euo pipefail
gold=$1 gate=$2 file=$3
unit=$(basename "$file" .sv)
work=$(mktemp -d /tmp/tev_equiv.XXXXXX)
trap 'rm -rf "$work"' EXIT

sram=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog

read_design() {
  local dir=$1 name=$2
  echo "read_verilog -lib -D FUNCTIONAL $sram/RM_IHPSG13_[12]P_[0-9]*_bm_bist.v"
  echo "read_slang -D SYNTHESIS --ignore-assertions --ignore-timing $(grep -v '^\s*$' "$dir/rtl/tev.f" | sed "s|^|$dir/|" | tr '\n' ' ') --top $unit"
  echo "hierarchy -top $unit; proc; memory; flatten; async2sync; opt_clean"
  echo "rename $unit $name"
  echo "design -stash $name"
}

{
  read_design "$gold" gold
  read_design "$gate" gate
  echo "design -copy-from gold -as gold gold"
  echo "design -copy-from gate -as gate gate"
  echo "equiv_make gold gate equiv"
  echo "hierarchy -top equiv"
  echo "equiv_simple -seq 2"
  echo "equiv_induct -seq 2"
  echo "equiv_status -assert"
} >"$work/equiv.ys"

TMPDIR=/tmp yosys -q -l "$work/equiv.log" "$work/equiv.ys" >/dev/null 2>&1 ||
  { tail -3 "$work/equiv.log"; exit 1; }
echo "equivalent: $unit in $gate matches $gold"
