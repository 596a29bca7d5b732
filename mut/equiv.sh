#!/usr/bin/env bash
# usage: mut/equiv.sh GOLD_DIR GATE_DIR FILE [ID]
# Proves that the mutated copy in GATE_DIR behaves like GOLD_DIR. A row with its
# own eqy configuration (mut/eqy/ID.eqy) gets a sequential proof from reset with
# eqy. Any other row gets Yosys equivalence checking (equiv_simple, equiv_induct)
# of the module of FILE, which matches registers by name. Exit 0 only on a
# complete proof.
set -euo pipefail
gold=$(cd "$1" && pwd) gate=$(cd "$2" && pwd) file=$3 id=${4:-}
unit=$(basename "$file" .sv)
work=$(mktemp -d /tmp/tev_equiv.XXXXXX)
trap 'rm -rf "$work"' EXIT

rtl_files() {
  grep -v '^\s*$' "$1/rtl/tev.f" | sed "s|^|$1/|" | tr '\n' ' '
}

# EQY
# The configuration names the designs by the placeholders @GOLD@ and @GATE@ (the
# two directories) and @GOLD_RTL@ and @GATE_RTL@ (the files of rtl/tev.f in each).
config=$gold/mut/eqy/$id.eqy
if [[ -n $id && -f $config ]]; then
  command -v eqy >/dev/null || { echo "mut/equiv.sh: eqy is not installed"; exit 1; }
  sed -e "s|@GOLD_RTL@|$(rtl_files "$gold")|g" -e "s|@GATE_RTL@|$(rtl_files "$gate")|g" \
    -e "s|@GOLD@|$gold|g" -e "s|@GATE@|$gate|g" "$config" >"$work/$id.eqy"
  status=0
  (cd "$work" && TMPDIR=/tmp eqy -j 1 -d "$work/run" "$work/$id.eqy") >"$work/eqy.log" 2>&1 || status=$?
  # eqy exits 0 on an undecided partition too, so only its PASS verdict counts.
  if ((status == 0)) && [[ -f $work/run/PASS ]] && grep -q 'DONE (PASS' "$work/eqy.log"; then
    grep -E 'Elapsed process time' "$work/eqy.log" | tail -1 || true
    echo "equivalent: $id, eqy proof of mut/eqy/$id.eqy"
    exit 0
  fi
  grep -E 'Could not prove|Failed|ERROR|DONE' "$work/eqy.log" | tail -5 || true
  echo "mut/equiv.sh: $id not proved by eqy (exit $status)"
  exit 1
fi

# EQUIV PASSES
# The simulation form is read, as in the eqy configurations, because the synthesis
# form places PDK cells that are not read here.
read_design() {
  local dir=$1 name=$2
  echo "read_slang --no-synthesis-define --ignore-assertions --ignore-timing $(rtl_files "$dir") --top $unit"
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
