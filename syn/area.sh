#!/usr/bin/env bash
# usage: syn/area.sh SYNTH_STAT
# Splits the synthesized area into SRAM macros and standard cells and compares
# the standard-cell area with 40 % of the macro area. Macro areas come from the
# macros' LEF sizes, because the report rounds them to three digits.
set -euo pipefail
stat=$1
lef_dir=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref/sg13g2_sram/lef
[[ -s $stat ]] || { echo "area: no synthesis report $stat"; exit 1; }
total=$(awk '/Chip area for module/ { print $NF }' "$stat")
[[ -n $total ]] || { echo "area: no chip area in $stat"; exit 1; }
macro=0 count=0
while read -r number name; do
  size=$(awk '$1 == "SIZE" { print $2 * $4; exit }' "$lef_dir/$name.lef")
  [[ -n $size ]] || { echo "area: no LEF size for $name"; exit 1; }
  macro=$(awk -v a="$macro" -v n="$number" -v s="$size" 'BEGIN { print a + n * s }')
  count=$((count + number))
done < <(awk '$3 ~ /^RM_IHPSG13_/ { print $1, $3 }' "$stat")
((count > 0)) || { echo "area: no SRAM macro in $stat"; exit 1; }
buffers=$(awk '$3 ~ /^sg13g2_buf_/ { sum += $2 } END { print sum + 0 }' "$stat")
awk -v total="$total" -v macro="$macro" -v count="$count" -v buffers="$buffers" 'BEGIN {
  logic = total - macro
  ratio = 100 * logic / macro
  printf "macros %d, macro area %.0f um2, standard-cell area %.0f um2\n", count, macro, logic
  printf "of which buffers %.0f um2 (%.1f%% of macro area)\n", buffers, 100 * buffers / macro
  printf "TARGET logic_area measured=%.1f%% target=<40%% %s\n", ratio, (ratio < 40) ? "PASS" : "MISS"
}'
