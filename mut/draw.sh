#!/usr/bin/env bash
set -euo pipefail

usage() {
  cat <<'EOF'
usage: mut/draw.sh -n COUNT -t TEST [-c control|data] [-s SEED] [-f TABLE] FILE...
Draws COUNT lines of logic (assignments, conditions, case items) from the RTL
FILEs with shuf and a seeded random stream, picks a fault for each from the
fixed operator list in mut/operators.py, and appends the rows to TABLE
(default mut/mutants.tsv) with TEST as the test that must catch them.
  -c CLASS  draw only control lines (conditions, case items, and assignments
            to state, valid, ready, enable, grant, count or pointer names)
            or only data lines (all other assignments)
  -s SEED   seed of the random stream (default tev); the stream also depends
            on the number of rows already in the table, so draws never repeat
Lines after the ASSERTIONS section, declarations, and lines already in the
table are never drawn. Rows are only appended, and the table is committed
before any mutant is run.
EOF
}

[[ ${1:-} == --help ]] && { usage; exit 0; }
cd "$(dirname "$0")/.."
count='' test='' class='' seed=tev table=mut/mutants.tsv
while getopts 'n:t:c:s:f:h' opt; do
  case $opt in
    n) count=$OPTARG ;;
    t) test=$OPTARG ;;
    c) class=$OPTARG ;;
    s) seed=$OPTARG ;;
    f) table=$OPTARG ;;
    *) usage; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
if [[ -z $count || -z $test || $# -eq 0 || ! $class =~ ^(control|data|)$ ]]; then
  usage
  exit 2
fi
if ! cat dv/*/tests.list | grep -q "^$test "; then
  echo "mut/draw.sh: no test $test in dv/*/tests.list" >&2
  exit 2
fi

if [[ ! -f $table ]]; then
  cat >"$table" <<'EOF'
# Deliberate one-line bugs for mutation testing. mut/run.sh applies each to a
# copy of the repository, never to the product files, and runs its test there.
# id	file	line	class	old text	new text	test	waiver reason
EOF
fi

# A seeded byte stream for shuf, so that a draw can be repeated.
stream() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

# CANDIDATE LINES
# Prints file, line number, class and trimmed text of every line of logic.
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
      if (done || synthesis || text == "" || text ~ /^(\/\/|`|\.|\()/ || text ~ /\t/) next
      if (text ~ /^(logic|localparam|parameter|input|output|typedef|import|module|function|task|int|genvar|wire|reg|for|return)([^A-Za-z0-9_]|$)/) next
      if (text ~ /\$(error|display|fatal)/ || text ~ /begin : g_/) next
      control = text ~ /^(if|end else if|else if) \(/ || text ~ /^[A-Za-z0-9_'\'']+(, [A-Za-z0-9_'\'']+)*:/
      if (!control && !(text ~ / (<=|=) / && text ~ /;$/)) next
      target = text
      sub(/ +(<=|=) .*/, "", target)
      sub(/^assign +/, "", target)
      if (target ~ /(^|_)(state|valid|ready|en|enable|grant|req|ack|count|ptr|pointer|level|mask|busy|full|empty|done|push|pop|advance|start|stop|clear|flush|hold|stall|sel|select)([_[]|$)/) control = 1
      printf "%s\t%d\t%s\t%s\n", file, FNR, (control ? "control" : "data"), text
    }' "$1"
}

rows=$(grep -vc '^#' "$table" || true)
last_id=$(awk -F'\t' '!/^#/ { sub(/^M/, "", $1); if ($1 + 0 > max) max = $1 + 0 } END { print max + 0 }' "$table")
drawn=0

while IFS=$'\t' read -r file line line_class text; do
  ((drawn < count)) || break
  [[ -z $class || $class == "$line_class" ]] || continue
  if awk -F'\t' -v file="$file" '$2 == file && $5 == ENVIRON["TEXT"] { found = 1 } END { exit !found }' \
    TEXT="$text" "$table"; then
    continue
  fi
  choice=$(printf '%s\n' "$text" | python3 mut/operators.py |
    shuf -n 1 --random-source=<(stream "$seed:$rows:$file:$line"))
  [[ -n $choice ]] || continue
  last_id=$((last_id + 1))
  drawn=$((drawn + 1))
  printf 'M%03d\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$last_id" "$file" "$line" "$line_class" "$text" \
    "${choice#*$'\t'}" "$test" >>"$table"
  echo "M$(printf '%03d' "$last_id") $file:$line ${choice%%$'\t'*}"
done < <(for file in "$@"; do candidates "$file"; done |
  shuf --random-source=<(stream "$seed:$rows:$*"))

if ((drawn < count)); then
  echo "mut/draw.sh: only $drawn lines could be drawn" >&2
  exit 1
fi
