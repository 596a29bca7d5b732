#!/usr/bin/env bash
set -euo pipefail

usage() {
  cat <<'EOF'
usage: mut/run.sh [-c] [-f TABLE] [-j JOBS] [ID...]
Applies each mutant of TABLE (default mut/mutants.tsv) to a copy of the
repository in $BUILD_DIR/mut/<id>/ and runs its test there with dv/run.sh -k.
  -c  only rows whose unit (file name without .sv) is in mut/ci_units.txt
Verdicts: KILLED (the test failed), SURVIVED, ERROR (build error or wall-clock
timeout, MUT_TIMEOUT seconds, default 300), GONE (the line is no longer in
the file). The run fails on an unwaived survivor, an ERROR, or more than two
waivers. A row that does not build or whose line is gone may be removed.
EOF
}

[[ ${1:-} == --help ]] && { usage; exit 0; }
cd "$(dirname "$0")/.."
table=mut/mutants.tsv ci=0 jobs=$(nproc)
while getopts 'cf:j:h' opt; do
  case $opt in
    c) ci=1 ;;
    f) table=$OPTARG ;;
    j) jobs=$OPTARG ;;
    *) usage; exit 2 ;;
  esac
done
shift $((OPTIND - 1))

export REPO=$PWD WORK=${BUILD_DIR:-build}/mut MUT_TIMEOUT=${MUT_TIMEOUT:-300}
[[ $WORK == /* ]] || WORK=$PWD/$WORK
mkdir -p "$WORK/logs"

# SELECTION
declare -A ci_units=()
if ((ci)); then
  while read -r unit _; do
    [[ -z ${unit:-} || $unit == \#* ]] || ci_units[$unit]=1
  done <mut/ci_units.txt
fi
selected=()
waivers=0
while IFS=$'\t' read -r id file _ _ _ _ _ waiver; do
  [[ -z $id || $id == \#* ]] && continue
  [[ -n ${waiver:-} && $waiver != equivalent* ]] && waivers=$((waivers + 1))
  if (($# > 0)); then
    [[ " $* " == *" $id "* ]] || continue
  elif ((ci)); then
    unit=$(basename "$file" .sv)
    [[ -n ${ci_units[$unit]:-} ]] || continue
  fi
  selected+=("$id")
done < <([[ -f $table ]] && cat "$table")

# ONE MUTANT
# Writes the verdict and a reason to $WORK/<id>.result.
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 note=${7:-} dir=$WORK/$1 target verdict reason
  rm -rf "$dir"
  mkdir -p "$dir"
  tar -C "$REPO" --exclude=./build --exclude=./.git -cf - . | tar -C "$dir" -xf -

  # The line is found by its text, nearest to its recorded number.
  target=$(OLD=$old awk -v recorded="$line" '
    { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] {
      distance = (NR > recorded) ? NR - recorded : recorded - NR
      if (best == "" || distance < best_distance) { best = NR; best_distance = distance }
    }
    END { print best }' "$dir/$file" 2>/dev/null || true)
  if [[ -z $target ]]; then
    echo "GONE line no longer in $file" >"$WORK/$id.result"
    rm -rf "$dir"
    return
  fi
  NEW=$new awk -v target="$target" '
    NR == target { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] }
    { print }' "$REPO/$file" >"$dir/$file"

  (cd "$dir" && BUILD_DIR=build KNOWN_ISSUES=/dev/null TEST_TIMEOUT=$MUT_TIMEOUT \
    dv/run.sh -j "$INNER_JOBS" -k "^$test\$") >"$WORK/logs/$id.log" 2>&1 || true
  reason=$(grep -m1 -E "^(PASS|FAIL) $test( |$)" "$WORK/logs/$id.log" || true)
  case $reason in
    "PASS $test") verdict=SURVIVED reason='' ;;
    *"(build "* | *"(timeout after"*) verdict=ERROR reason=${reason#"FAIL $test "} reason=${reason/"see build/"/"see $dir/build/"} ;;
    "FAIL $test "*) verdict=KILLED reason=${reason#"FAIL $test "} ;;
    *) verdict=ERROR reason="no result for $test, see $WORK/logs/$id.log" ;;
  esac
  # A survivor marked equivalent passes only with a complete equivalence proof.
  if [[ $verdict == SURVIVED && $note == equivalent* ]]; then
    if mut/equiv.sh "$REPO" "$dir" "$file" >>"$WORK/logs/$id.log" 2>&1; then
      verdict=EQUIVALENT reason='(proved by mut/equiv.sh)'
    else
      reason='(equivalence not proved)'
    fi
  fi
  echo "$verdict $reason" >"$WORK/$id.result"
  [[ $verdict == ERROR ]] || rm -rf "$dir"
}
export -f run_one

if ((${#selected[@]} > 0)); then
  parallel=$((${#selected[@]} < jobs ? ${#selected[@]} : jobs))
  export INNER_JOBS=$((jobs / parallel > 0 ? jobs / parallel : 1))
  for id in "${selected[@]}"; do
    rm -f "$WORK/$id.result"
    awk -F'\t' -v id="$id" '$1 == id { printf "%s\n%s\n%s\n%s\n%s\n%s\n%s\n", $1, $2, $3, $5, $6, $7, $8 }' "$table"
  done | xargs -d '\n' -n 7 -P "$parallel" bash -c 'run_one "$1" "$2" "$3" "$4" "$5" "$6" "$7"' _
fi

# REPORT
declare -A count=([KILLED]=0 [EQUIVALENT]=0 [SURVIVED]=0 [ERROR]=0 [GONE]=0)
status=0
for id in "${selected[@]}"; do
  read -r verdict reason <"$WORK/$id.result" || verdict=ERROR reason="no result"
  waiver=$(awk -F'\t' -v id="$id" '$1 == id { print $8 }' "$table")
  count[$verdict]=$((count[$verdict] + 1))
  if [[ $verdict == SURVIVED && -n $waiver && $waiver != equivalent* ]]; then
    echo "SURVIVED $id (waived: $waiver)"
  elif [[ $verdict == GONE ]]; then
    echo "GONE $id ($reason: remove the row)"
  elif [[ $reason == "(build error"* ]]; then
    echo "ERROR $id $reason (the mutant does not build: the row may be removed)"
    status=1
  else
    echo "$verdict $id${reason:+ $reason}"
    [[ $verdict == SURVIVED || $verdict == ERROR ]] && status=1
  fi
done
if ((waivers > 2)); then
  echo "mut/run.sh: $waivers waivers in $table, at most 2 are allowed"
  status=1
fi
echo "${#selected[@]} mutants: ${count[KILLED]} killed, ${count[EQUIVALENT]} equivalent, ${count[SURVIVED]} survived, ${count[ERROR]} error, ${count[GONE]} gone"
if ((ci)) && ((${#ci_units[@]} > 0)) && ((${#selected[@]} == 0)); then
  echo "mut/run.sh: no rows for the units in mut/ci_units.txt"
  status=1
fi
exit $status
