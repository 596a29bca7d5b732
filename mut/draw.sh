#!/usr/bin/env bash
set -euo pipefail

usage() {
  cat <<'EOF'
usage: mut/draw.sh -a TOTAL [-s SEED] [-f TABLE]
       mut/draw.sh -n COUNT -t TESTS [-c control|data] [-s SEED] [-f TABLE] FILE...
Draws lines of logic (assignments, conditions, case items, function returns) from
the RTL with shuf and a seeded random stream, picks a fault for each from the fixed
operator list in mut/operators.py, and appends the rows to TABLE (default
mut/mutants.tsv). TESTS is a comma-separated list of tests from dv/*/tests.list,
run in order until one fails.
  -a TOTAL  draw the full set over every unit of rtl/ (rtl/*.sv, rtl/common/*.sv):
            each unit gets TOTAL times its share of the lines of logic, at least
            three, at least half of them control lines, and counts the rows it
            already has. Its tests come from mut/unit_tests.txt. Rows whose line
            is gone are removed first, and moved lines get their new number.
            A unit with too few lines of logic draws from its input port
            connections and loop headers as well, and then puts a second fault
            on a line it already has.
  -n COUNT  draw COUNT rows from the FILEs with the tests TESTS
  -c CLASS  draw only control lines (conditions, case items, and assignments
            to state, valid, ready, enable, grant, count or pointer names)
            or only data lines (all other assignments)
  -s SEED   seed of the random stream (default tev)
Lines after the ASSERTIONS section, declarations, and lines already in the
table are never drawn. Rows are only appended, and the table is committed
before any mutant is run.
EOF
}

[[ ${1:-} == --help ]] && { usage; exit 0; }
cd "$(dirname "$0")/.."
count='' total='' tests='' class='' seed=tev table=mut/mutants.tsv
while getopts 'a:n:t:c:s:f:h' opt; do
  case $opt in
    a) total=$OPTARG ;;
    n) count=$OPTARG ;;
    t) tests=$OPTARG ;;
    c) class=$OPTARG ;;
    s) seed=$OPTARG ;;
    f) table=$OPTARG ;;
    *) usage; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
if [[ -n $total ]]; then
  [[ $total =~ ^[0-9]+$ && -z $count && -z $tests && -z $class && $# -eq 0 ]] || { usage; exit 2; }
elif [[ -z $count || -z $tests || $# -eq 0 || ! $class =~ ^(control|data|)$ ]]; then
  usage
  exit 2
fi

known_test() {
  local test
  for test in ${1//,/ }; do
    if ! grep -qh "^$test " dv/*/tests.list; then
      echo "mut/draw.sh: no test $test in dv/*/tests.list" >&2
      return 1
    fi
  done
}

if [[ ! -f $table ]]; then
  cat >"$table" <<'EOF'
# Deliberate one-line bugs for mutation testing. mut/run.sh applies each to a
# copy of the repository, never to the product files, and runs its tests there.
# id	file	line	class	old text	new text	tests	waiver reason
EOF
fi

# A seeded byte stream for shuf, so that a draw can be repeated.
stream() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

# CANDIDATE LINES
# Prints file, line number, class, pool and trimmed text of every line of logic
# (pool "logic"), and of every port connection and loop header (pool "extra";
# a connection also gets the instantiated module in a sixth column).
candidates() {
  awk -v file="$1" '
    /ASSERTIONS|assert property|default clocking/ { done = 1 }
    /^endmodule/ { done = 0 }
    /^`ifdef SYNTHESIS/ { synthesis = 1 }
    /^`(else|endif)/ { synthesis = 0 }
    /begin : g_macro/ { macro_depth = 0; in_macro = 1; macro_start = NR }
    {
      text = $0
      sub(/^[ \t]+/, "", text)
      sub(/[ \t]+$/, "", text)
      if (in_macro) {
        line = " " text " "
        macro_depth -= gsub(/[^A-Za-z0-9_]end[^A-Za-z0-9_]/, " ", line)
        if (macro_depth <= 0 && NR > macro_start) in_macro = 0
        macro_depth += gsub(/[^A-Za-z0-9_]begin[^A-Za-z0-9_]/, " ", line)
        next
      }
      if (done || synthesis || text == "" || text ~ /\t/) next

      # instances: parameters first, then port connections
      if (match(text, /^tev_[A-Za-z0-9_]+ +(#\(|u_[A-Za-z0-9_]+ +\()/)) {
        instance = text
        sub(/ .*/, "", instance)
        ports = text !~ /#\($/
        next
      }
      if (instance != "" && text ~ /^\) +u_[A-Za-z0-9_]+ +\($/) { ports = 1; next }
      if (instance != "" && text ~ /^\);/) { instance = ""; ports = 0; next }
      if (instance != "" && ports && text ~ /^\.[A-Za-z0-9_]+ *\(.+\),?$/) {
        port = text
        sub(/^\./, "", port)
        sub(/[ (].*/, "", port)
        control = port ~ /(^|_)(state|valid|ready|en|enable|grant|req|ack|count|ptr|pointer|level|mask|busy|full|empty|done|push|pop|advance|start|stop|clear|flush|hold|stall|sel|select|reset|rst_n|active)([_[]|$)/
        printf "%s\t%d\t%s\textra\t%s\t%s\n", file, FNR, (control ? "control" : "data"), text, instance
        next
      }
      if (text ~ /^for \(.* (<|<=|>|>=) .*\) begin$/) {
        printf "%s\t%d\tcontrol\textra\t%s\t\n", file, FNR, text
        next
      }
      if (text ~ /^(\/\/|`|\.|\()/) next

      if (text ~ /^return .+;$/) {
        printf "%s\t%d\tdata\tlogic\t%s\t\n", file, FNR, text
        next
      }
      if (text ~ /^(logic|localparam|parameter|input|output|typedef|import|module|function|task|int|genvar|wire|reg|for|return)([^A-Za-z0-9_]|$)/) next
      if (text ~ /\$(error|display|fatal)/ || text ~ /begin : g_/) next
      # Case items end in a statement or begin. A field of a struct literal
      # ("NumLinks: 12,") and a package scope are not case items.
      item = text ~ /^[A-Za-z0-9_'\'']+(, [A-Za-z0-9_'\'']+)*:[^:]/ && text ~ /(;|begin)$/
      control = text ~ /^(if|end else if|else if) \(/ || item
      if (!control && !(text ~ / (<=|=) / && text ~ /;$/)) next
      target = text
      sub(/ +(<=|=) .*/, "", target)
      sub(/^assign +/, "", target)
      if (target ~ /(^|_)(state|valid|ready|en|enable|grant|req|ack|count|ptr|pointer|level|mask|busy|full|empty|done|push|pop|advance|start|stop|clear|flush|hold|stall|sel|select)([_[]|$)/) control = 1
      printf "%s\t%d\t%s\tlogic\t%s\t\n", file, FNR, (control ? "control" : "data"), text
    }' "$1"
}

# A port connection is drawn only when it feeds an input of the instance.
input_port() {
  local text=$1 module=$2 port source
  port=${text#.}
  port=${port%%[ (]*}
  source=$(ls rtl/"$module".sv rtl/common/"$module".sv 2>/dev/null | head -n 1) || true
  [[ -n $source ]] && grep -qE "^[[:space:]]*input[[:space:]].*[^A-Za-z0-9_]$port(,|[[:space:]]*\$|[[:space:]]*\[)" "$source"
}

# Table rows already holding the text of a line of FILE.
in_table() {
  awk -F'\t' -v file="$1" '$2 == file && $5 == ENVIRON["TEXT"] { found = 1 } END { exit !found }' \
    TEXT="$2" "$table"
}

last_id=$(awk -F'\t' '!/^#/ { sub(/^M/, "", $1); if ($1 + 0 > max) max = $1 + 0 } END { print max + 0 }' "$table")

# Appends one row for a candidate line, or returns 1 if no operator applies.
add_row() {
  local file=$1 line=$2 line_class=$3 text=$4 row_tests=$5 choice
  choice=$(printf '%s\n' "$text" | python3 mut/operators.py |
    shuf -n 1 --random-source=<(stream "$seed:$file:$line:$text"))
  [[ -n $choice ]] || return 1
  last_id=$((last_id + 1))
  printf 'M%03d\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$last_id" "$file" "$line" "$line_class" "$text" \
    "${choice#*$'\t'}" "$row_tests" >>"$table"
  echo "M$(printf '%03d' "$last_id") $file:$line $line_class ${choice%%$'\t'*}"
}

# Appends a row with another fault for a line already in the table, or returns 1
# if every operator that applies to it is used.
add_row_again() {
  local file=$1 line=$2 line_class=$3 text=$4 row_tests=$5 choice
  choice=$(printf '%s\n' "$text" | python3 mut/operators.py |
    TEXT=$text awk -F'\t' -v file="$file" -v table="$table" '
      BEGIN {
        while ((getline row < table) > 0) {
          split(row, field, "\t")
          if (field[2] == file && field[5] == ENVIRON["TEXT"]) used[field[6]] = 1
        }
      }
      !($2 in used)' |
    shuf -n 1 --random-source=<(stream "$seed:$file:$line:$text:again"))
  [[ -n $choice ]] || return 1
  last_id=$((last_id + 1))
  printf 'M%03d\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$last_id" "$file" "$line" "$line_class" "$text" \
    "${choice#*$'\t'}" "$row_tests" >>"$table"
  echo "M$(printf '%03d' "$last_id") $file:$line $line_class ${choice%%$'\t'*} (second fault on the line)"
}

# ONE DRAW
if [[ -z $total ]]; then
  known_test "$tests" || exit 2
  rows=$(grep -vc '^#' "$table" || true)
  drawn=0
  while IFS=$'\t' read -r file line line_class _ text _; do
    ((drawn < count)) || break
    [[ -z $class || $class == "$line_class" ]] || continue
    TEXT=$text in_table "$file" "$text" && continue
    add_row "$file" "$line" "$line_class" "$text" "$tests" || continue
    drawn=$((drawn + 1))
  done < <(for file in "$@"; do candidates "$file"; done | awk -F'\t' '$4 == "logic"' |
    shuf --random-source=<(stream "$seed:$rows:$*"))
  if ((drawn < count)); then
    echo "mut/draw.sh: only $drawn lines could be drawn" >&2
    exit 1
  fi
  exit 0
fi

# FULL SET
mapfile -t units < <(ls rtl/*.sv rtl/common/*.sv | sort)
declare -A unit_tests=()
while read -r unit unit_list _; do
  [[ -z ${unit:-} || $unit == \#* ]] && continue
  unit_tests[$unit]=$unit_list
done <mut/unit_tests.txt
for file in "${units[@]}"; do
  unit=$(basename "$file" .sv)
  [[ -n ${unit_tests[$unit]:-} ]] || { echo "mut/draw.sh: no tests for $unit in mut/unit_tests.txt" >&2; exit 2; }
  known_test "${unit_tests[$unit]}" || exit 2
done

# Rows whose line is gone leave the table, and moved lines get their new number.
pruned=$(mktemp)
trap 'rm -f "$pruned"' EXIT
while IFS= read -r row; do
  if [[ -z $row || $row == \#* ]]; then
    printf '%s\n' "$row" >>"$pruned"
    continue
  fi
  IFS=$'\t' read -r id file line _ old _ <<<"$row"
  target=$(OLD=$old awk -v recorded="$line" '
    { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] {
      distance = (NR > recorded) ? NR - recorded : recorded - NR
      if (best == "" || distance < best_distance) { best = NR; best_distance = distance }
    }
    END { print best }' "$file" 2>/dev/null || true)
  if [[ -z $target ]]; then
    echo "$id removed: its line is no longer in $file"
    continue
  fi
  if [[ $target != "$line" ]]; then
    echo "$id moved: $file:$line is now line $target"
  fi
  printf '%s\n' "$row" | awk -F'\t' -v OFS='\t' -v line="$target" '{ $3 = line; print }' >>"$pruned"
done <"$table"
cp "$pruned" "$table"

logic_lines=0
declare -A unit_lines=()
for file in "${units[@]}"; do
  unit_lines[$file]=$(candidates "$file" | awk -F'\t' '$4 == "logic"' | wc -l)
  logic_lines=$((logic_lines + unit_lines[$file]))
done

for file in "${units[@]}"; do
  unit=$(basename "$file" .sv)
  # A package of constants and types has no line that an operator can take.
  if grep -q '^package ' "$file" && [[ -z $(candidates "$file") ]]; then
    echo "$unit: constants and types only, no line to draw"
    continue
  fi
  quota=$(awk -v t="$total" -v n="${unit_lines[$file]}" -v all="$logic_lines" \
    'BEGIN { q = int(t * n / all + 0.5); print (q < 3) ? 3 : q }')
  read -r have have_control < <(awk -F'\t' -v file="$file" '
    !/^#/ && $2 == file { n++; if ($4 == "control") c++ } END { print n + 0, c + 0 }' "$table")
  want_control=$(((quota + 1) / 2 - have_control))
  ((want_control > 0)) || want_control=0
  want=$((quota - have))
  ((want > 0)) || { echo "$unit: $have rows, quota $quota"; continue; }
  ((want_control <= want)) || want_control=$want
  want_data=$((want - want_control))
  echo "$unit: $have rows, quota $quota, $((unit_lines[$file])) lines of logic: drawing $want_control control and $want_data data"

  # Control lines first, then data, then either class, then the extra pool, and
  # last a second fault on a line that already has one.
  shuffled=$(candidates "$file" | shuf --random-source=<(stream "$seed:$file"))
  for pass in control data any extra again; do
    while IFS=$'\t' read -r _ line line_class pool text module; do
      ((want_control + want_data > 0)) || break
      [[ -n $line ]] || continue
      case $pass in
        control | data) [[ $pool == logic && $line_class == "$pass" ]] || continue ;;
        any) [[ $pool == logic ]] || continue ;;
        extra) [[ $pool == extra ]] || continue ;;
        again)
          [[ $pool == logic ]] || continue
          add_row_again "$file" "$line" "$line_class" "$text" "${unit_tests[$unit]}" || continue
          want_data=$((want_data + want_control - 1)) want_control=0
          continue
          ;;
      esac
      if [[ $pass == control || $pass == data ]]; then
        [[ $line_class == control ]] && ((want_control == 0)) && continue
        [[ $line_class == data ]] && ((want_data == 0)) && continue
      fi
      [[ -z $module ]] || input_port "$text" "$module" || continue
      TEXT=$text in_table "$file" "$text" && continue
      add_row "$file" "$line" "$line_class" "$text" "${unit_tests[$unit]}" || continue
      if [[ $line_class == control && $want_control -gt 0 ]] || ((want_data == 0)); then
        want_control=$((want_control - 1))
      else
        want_data=$((want_data - 1))
      fi
    done <<<"$shuffled"
  done
  if ((want_control + want_data > 0)); then
    echo "mut/draw.sh: $unit is $((want_control + want_data)) rows short" >&2
    exit 1
  fi
done
echo "$(grep -vc '^#' "$table") rows in $table"
