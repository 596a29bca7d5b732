#!/usr/bin/env bash
# usage: syn/area.sh SYNTH_STAT
# Splits the synthesized area into SRAM macros and standard cells, prints the standard-cell
# area and flops of each unit under the top, and compares the standard-cell area with 40 %
# of the macro area. Reads flat and hierarchical reports of Yosys stat. Cell areas come from
# the typical Liberty files that the report was made with, and every module's cell lines
# must add up to its reported chip area. Macro areas come from the macros' LEF sizes.
set -euo pipefail
stat=${1:?usage: syn/area.sh SYNTH_STAT}
cell_lib=${FLOW_HOME:?FLOW_HOME not set}/platforms/ihp-sg13g2/lib/sg13g2_stdcell_typ_1p20V_25C.lib
sram=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref/sg13g2_sram
[[ -s $stat ]] || { echo "area: no synthesis report $stat"; exit 1; }
[[ -s $cell_lib ]] || { echo "area: no cell library $cell_lib"; exit 1; }

# MACRO LIBRARIES AND SIZES
macros=$(grep -o 'RM_IHPSG13_[A-Za-z0-9_]*' "$stat" | sort -u || true)
[[ -n $macros ]] || { echo "area: no SRAM macro in $stat"; exit 1; }
libs=$cell_lib sizes=""
for macro in $macros; do
  lib=$sram/lib/${macro}_typ_1p20V_25C.lib lef=$sram/lef/$macro.lef
  [[ -s $lib && -s $lef ]] || { echo "area: no Liberty or LEF file for $macro"; exit 1; }
  size=$(awk '$1 == "SIZE" { print $2 * $4; exit }' "$lef")
  [[ -n $size ]] || { echo "area: no LEF size for $macro"; exit 1; }
  libs="$libs $lib" sizes="$sizes $macro=$size"
done

# Units whose parts get their own rows
expand="tev_link_rx tev_link_store tev_pattern_inj"

# shellcheck disable=SC2086
awk -v stat="$stat" -v sizes="$sizes" -v expand="$expand" '
function fail(message) {
  print "area: " message
  failed = 1
  exit 1
}

function base(module) {
  sub(/\$.*/, "", module)
  return module
}

# Instance path below the top, from a uniquified module name, or the module name
function path_of(module, name) {
  name = module
  if (sub(/^[^$]*\$/, "", name) && index(name, top ".") == 1) return substr(name, length(top) + 2)
  return module
}

function group_of(path) {
  gsub(/\[[0-9]+\]/, "[*]", path)
  return path
}

# Cells, flops and macros of a module and everything under it
function total(module, child, key, parts) {
  if (module in done) return
  if (!(module in reported)) fail("module " module " is instantiated but has no section")
  if (module in visiting) fail("module " module " instantiates itself")
  visiting[module] = 1
  sum_area[module] = local_area[module]
  sum_macro_area[module] = local_macro_area[module]
  sum_flops[module] = local_flops[module]
  sum_macros[module] = local_macros[module]
  sum_buffers[module] = local_buffers[module]
  for (key in child_count) {
    split(key, parts, SUBSEP)
    if (parts[1] != module) continue
    child = parts[2]
    total(child)
    sum_area[module] += child_count[key] * sum_area[child]
    sum_macro_area[module] += child_count[key] * sum_macro_area[child]
    sum_flops[module] += child_count[key] * sum_flops[child]
    sum_macros[module] += child_count[key] * sum_macros[child]
    sum_buffers[module] += child_count[key] * sum_buffers[child]
  }
  delete visiting[module]
  done[module] = 1
}

function row(label, instances, cells, flops) {
  printf "%-40s %5d %14.0f %8d %7.1f\n", label, instances, cells, flops, 100 * cells / logic
  table_cells += cells
}

# One row per group of instances under module, with the parts of an expanded unit below it
function rows(module, depth, count, prefix, key, parts, child, group, seen, groups, order, n, i) {
  n = 0
  for (key in child_count) {
    split(key, parts, SUBSEP)
    if (parts[1] != module) continue
    child = parts[2]
    group = group_of(path_of(child))
    if (prefix != "" && index(group, prefix) == 1) group = substr(group, length(prefix) + 1)
    if (!(group in seen)) order[++n] = group
    seen[group] += count * child_count[key]
    groups[group] = groups[group] SUBSEP child
  }
  sort_strings(order, n)
  for (i = 1; i <= n; i++) emit(order[i], seen[order[i]], groups[order[i]], depth)
}

function emit(group, instances, members, depth, list, m, k, cells, flops, own_cells, own_flops, label, first) {
  split(substr(members, 2), list, SUBSEP)
  cells = flops = own_cells = own_flops = 0
  for (k in list) {
    m = list[k]
    cells += sum_area[m] - sum_macro_area[m]
    flops += sum_flops[m]
    own_cells += local_area[m] - local_macro_area[m]
    own_flops += local_flops[m]
    first = m
  }
  # Uniquified modules are listed once each, shared ones once with their count
  if (length(list) == 1) {
    cells *= instances
    flops *= instances
    own_cells *= instances
    own_flops *= instances
  }
  label = sprintf("%*s%s", 2 * depth, "", group)
  if (index(" " expand " ", " " base(first) " ") == 0) {
    row(label, instances, cells, flops)
    return
  }
  printf "%-40s %5d %14.0f %8d %7.1f\n", label, instances, cells, flops, 100 * cells / logic
  row(sprintf("%*s%s", 2 * depth + 2, "", "(own logic)"), instances, own_cells, own_flops)
  rows_of_group(list, depth + 1, instances)
}

# Children of every member of a group, keyed by their path below the group
function rows_of_group(list, depth, instances, k, m, key, parts, child, path, group, seen, groups, order, n, i, member_path, count) {
  n = 0
  for (k in list) {
    m = list[k]
    member_path = path_of(m)
    for (key in child_count) {
      split(key, parts, SUBSEP)
      if (parts[1] != m) continue
      child = parts[2]
      path = path_of(child)
      if (index(path, member_path ".") == 1) path = substr(path, length(member_path) + 2)
      group = group_of(path)
      count = child_count[key] * (length(list) == 1 ? instances : 1)
      if (!(group in seen)) order[++n] = group
      seen[group] += count
      groups[group] = groups[group] SUBSEP child
    }
  }
  sort_strings(order, n)
  for (i = 1; i <= n; i++) emit(order[i], seen[order[i]], groups[order[i]], depth)
}

function sort_strings(list, n, i, j, swap) {
  for (i = 2; i <= n; i++)
    for (j = i; j > 1 && list[j - 1] > list[j]; j--) {
      swap = list[j]; list[j] = list[j - 1]; list[j - 1] = swap
    }
}

BEGIN {
  n = split(sizes, pairs, " ")
  for (i = 1; i <= n; i++) {
    split(pairs[i], pair, "=")
    lef_size[pair[1]] = pair[2]
  }
}

# LIBERTY CELL AREAS
FILENAME != stat && /^[ \t]*cell[ \t]*\(/ {
  cell = $0
  sub(/^[^(]*\([ \t"]*/, "", cell)
  sub(/[ \t"]*\).*/, "", cell)
  next
}
FILENAME != stat && /^[ \t]*area[ \t]*:/ && cell != "" {
  value = $0
  sub(/^[^:]*:[ \t]*/, "", value)
  sub(/[ \t]*;.*/, "", value)
  lib_area[cell] = value + 0
  cell = ""
  next
}
FILENAME != stat { next }

# REPORT SECTIONS
/^=== .* ===$/ {
  section = $0
  sub(/^=== /, "", section)
  sub(/ ===$/, "", section)
  if (section == "design hierarchy") {
    module = ""
    hierarchical = 1
  } else {
    module = section
    if (module in reported) fail("module " module " listed twice")
    reported[module] = -1
    modules++
  }
  in_children = 0
  next
}

/Chip area for top module/ {
  top = $0
  sub(/^.*module .\\?/, "", top)
  sub(/.: .*$/, "", top)
  top_reported = $NF
  next
}

/Chip area for module/ {
  name = $0
  sub(/^.*module .\\?/, "", name)
  sub(/.: .*$/, "", name)
  if (name != module) fail("chip area of " name " inside the section of " module)
  reported[module] = $NF
  next
}

module == "" { next }

NF == 3 && $2 == "-" && $3 == "submodules" { in_children = 1; next }

in_children && NF == 3 && $1 ~ /^[0-9]+$/ && $2 == "-" {
  child_count[module, $3] += $1
  next
}

NF == 3 && $1 ~ /^[0-9]+$/ && $3 ~ /^(\$|sg13g2_|RM_IHPSG13_)/ {
  if (!($3 in lib_area)) fail("cell " $3 " of " module " is in no Liberty file")
  local_area[module] += $1 * lib_area[$3]
  if ($3 ~ /^RM_IHPSG13_/) {
    local_macro_area[module] += $1 * lib_area[$3]
    local_macros[module] += $1
    local_named[module, $3] += $1
  }
  if ($3 ~ /^sg13g2_(s?df|dl[hl])/) local_flops[module] += $1
  if ($3 ~ /^sg13g2_buf_/) local_buffers[module] += $1 * lib_area[$3]
  next
}

END {
  if (failed) exit 1
  if (modules == 0) fail("no module section in " stat)
  if (top == "") {
    if (hierarchical || modules != 1) fail("no top module total in " stat)
    for (module in reported) top = module
  }
  if (!(top in reported)) fail("no section for the top module " top)
  for (module in reported) {
    if (reported[module] < 0) fail("no chip area for module " module)
    difference = local_area[module] - reported[module]
    if (difference < 0) difference = -difference
    if (difference > 0.01 + 1e-6 * reported[module])
      fail(sprintf("cells of %s add up to %.3f um2, the report says %.3f um2", module, local_area[module], reported[module]))
  }
  total(top)
  if (hierarchical) {
    difference = sum_area[top] - top_reported
    if (difference < 0) difference = -difference
    if (difference > 0.01 + 1e-6 * top_reported)
      fail(sprintf("modules of %s add up to %.3f um2, the hierarchy total is %.3f um2", top, sum_area[top], top_reported))
  }

  # Macro area from LEF sizes, counted through the hierarchy
  macro = 0
  for (name in lef_size) {
    count = instances_of(top, name)
    macro += count * lef_size[name]
  }
  if (sum_macros[top] == 0 || macro <= 0) fail("no SRAM macro under " top)
  logic = sum_area[top] - sum_macro_area[top]
  ratio = 100 * logic / macro
  if (!(ratio > 0 && ratio < 1000)) fail(sprintf("standard-cell ratio %.1f%% is out of range", ratio))

  # UNITS
  if (hierarchical) {
    printf "%-40s %5s %14s %8s %7s\n", "unit", "inst", "cells (um2)", "flops", "share"
    table_cells = 0
    if (local_area[top] - local_macro_area[top] > 0 || local_flops[top] > 0)
      row("(top glue)", 1, local_area[top] - local_macro_area[top], local_flops[top])
    rows(top, 0, 1, "")
    difference = table_cells - logic
    if (difference < 0) difference = -difference
    if (difference > 0.01 + 1e-6 * logic) fail(sprintf("unit rows add up to %.0f um2, not %.0f um2", table_cells, logic))
    printf "%-40s %5s %14.0f %8d %7.1f\n", "total", "", logic, sum_flops[top], 100
  } else {
    print "flat report: per-unit figures need SYNTH_HIERARCHICAL=1"
  }

  printf "macros %d, macro area %.0f um2, standard-cell area %.0f um2, flops %d\n", sum_macros[top], macro, logic, sum_flops[top]
  printf "of which buffers %.0f um2 (%.1f%% of macro area)\n", sum_buffers[top], 100 * sum_buffers[top] / macro
  printf "TARGET logic_area measured=%.1f%% target=<40%% %s\n", ratio, (ratio < 40) ? "PASS" : "MISS"
}

function instances_of(module, name, key, parts, count) {
  count = local_named[module, name] + 0
  for (key in child_count) {
    split(key, parts, SUBSEP)
    if (parts[1] == module) count += child_count[key] * instances_of(parts[2], name)
  }
  return count
}
' $libs "$stat"
