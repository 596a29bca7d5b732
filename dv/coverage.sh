#!/usr/bin/env bash
set -euo pipefail

usage() {
  cat <<'EOF'
usage: dv/coverage.sh [-k REGEX] [-j JOBS] [-r]
  -k REGEX  run only tests whose name matches REGEX (the figures then cover a subset)
  -j JOBS   parallel builds and runs (default: nproc)
  -r        report again from the data of the last run, with the current waivers
Runs the tests of dv/*/tests.list through dv/run.sh with Verilator line, branch and
user coverage, on a copy of rtl/, dv/ and formal/ in $BUILD_DIR/coverage
(BUILD_DIR=build). dv/coverage.vlt leaves the testbench files out of the line and
branch coverage, which is reported for the RTL only. The data of the tests that passed is merged over instances and
testbenches and reported for every file of rtl/tev.f. A line counts as covered when
every coverage point on it (statement block, if or else arm, case item) was hit at
least once. Exclusions are read from dv/coverage_waivers.txt, one a line:
  <file> * <reason>                 leaves out the whole file
  <file> "<source text>" <reason>   leaves out the points that start on every line
                                    containing the text
  <file> bin=<bin> <reason>         leaves out the cover point of that file with that
                                    bin name (or cover label)
The run is also the pass/fail run of the tests: dv/known_issues.list is honoured as
in dv/run.sh. The last line is "COVERAGE lines=<pct>% target=90% PASS|MISS". PASS
also needs at least one cover point and every cover point hit. Exit status: 0 PASS,
1 MISS, 2 a test failed, a waiver is stale or hit, or a file or point could not be
measured or parsed.
EOF
}

cd "$(dirname "$0")/.."
regex='.'
jobs=$(nproc)
rerun=1
while getopts 'k:j:rh' opt; do
  case $opt in
    k) regex=$OPTARG ;;
    j) jobs=$OPTARG ;;
    r) rerun=0 ;;
    *) usage; exit 2 ;;
  esac
done

target=90
mkdir -p "${BUILD_DIR:-build}/coverage"
out=$(cd "${BUILD_DIR:-build}/coverage" && pwd)
source=$out/source
data=$out/data
broken=0

# RUN
# The sources are copied first, so edits made to the tree during a long run can
# not shift the line numbers of the annotation. The top-level testbench takes over
# 15 minutes of CPU time to compile with coverage, and over 20 minutes of wall time
# on a loaded machine, so builds get an hour here.
status=0
if ((rerun)); then
  rm -rf "$source" "$data" "$out/annotate" "$out"/*.dat
  mkdir -p "$source" "$data"
  cp -r rtl dv formal "$source"/
  (
    cd "$source"
    BUILD_DIR=$out COVERAGE_DIR=$data TEST_TIMEOUT=${TEST_TIMEOUT:-1800} \
      BUILD_TIMEOUT=${BUILD_TIMEOUT:-3600} \
      VERILATOR_EXTRA_FLAGS='--coverage-line --coverage-user dv/coverage.vlt' \
      dv/run.sh -k "$regex" -j "$jobs"
  ) | tee "$out/run.txt" || status=$?
else
  [[ -f $out/run.txt ]] || { echo "coverage: no earlier run in $out"; exit 2; }
  rm -rf "$out/annotate"
  cp dv/coverage_waivers.txt "$source/dv/"
  if grep -qE '^(FAIL|XPASS) ' "$out/run.txt" || ! grep -qE '^[0-9]+ passed, ' "$out/run.txt"; then
    status=1
  fi
fi
if ((status != 0)); then
  echo "coverage: dv/run.sh failed, the data of failed tests is left out"
  broken=1
fi

# The run must end with its summary, and every test must have a verdict.
if ! summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$out/run.txt"); then
  echo "coverage: no summary line in the output of dv/run.sh"
  broken=1
else
  verdicts=$(grep -cE '^(PASS|FAIL|XFAIL|XPASS) ' "$out/run.txt") || true
  read -r passed _ failed _ <<<"$summary"
  xfailed=$(grep -cE '^XFAIL ' "$out/run.txt") || true
  if ((verdicts != passed + failed + xfailed)); then
    echo "coverage: $verdicts verdicts for $passed passed, $failed failed and $xfailed xfail"
    broken=1
  fi
fi

# Only tests that passed contribute. A failing test may have stopped before writing
# its data, or written the data of a run that went wrong.
inputs=()
while read -r verdict name _; do
  case $verdict in
    PASS)
      if [[ -s $data/$name.dat ]]; then
        inputs+=("$data/$name.dat")
      else
        echo "coverage: $name passed but wrote no coverage data"
        broken=1
      fi
      ;;
    XFAIL | FAIL | XPASS) echo "coverage: $name ($verdict) left out" ;;
  esac
done <"$out/run.txt"
if ((${#inputs[@]} == 0)); then
  echo "coverage: no test data"
  echo "COVERAGE lines=0.0% target=${target}% MISS"
  exit 2
fi

# MERGE
# The hierarchy and the page (which names the parameterized module) are dropped from
# every point, so a point is merged over all instances and all testbenches.
verilator_coverage --write "$out/all.dat" "${inputs[@]}" >/dev/null
sed -e 's/\x01h\x02[^'\'']*//' -e 's/\x01page\x02[^\x01]*//' "$out/all.dat" >"$out/flat.dat"
verilator_coverage --write "$out/merged.dat" "$out/flat.dat" >/dev/null

# WAIVERS
declare -A file_waived=()
whole_file='^([^ ]+) +[*] +[^ ]'
some_lines='^([^ ]+) +"([^"]+)" +[^ ]'
one_bin='^([^ ]+) +bin=([^ ]+) +[^ ]'
: >"$out/waived.txt"
: >"$out/cover_waivers.txt"
while IFS= read -r entry; do
  [[ -z $entry || $entry == \#* ]] && continue
  if [[ $entry =~ $one_bin ]]; then
    echo "${BASH_REMATCH[1]} ${BASH_REMATCH[2]}" >>"$out/cover_waivers.txt"
  elif [[ $entry =~ $whole_file ]]; then
    file_waived[${BASH_REMATCH[1]}]=1
  elif [[ $entry =~ $some_lines ]]; then
    file=${BASH_REMATCH[1]} text=${BASH_REMATCH[2]}
    lines=$(grep -nF -- "$text" "$source/$file" 2>/dev/null | cut -d: -f1) || true
    if [[ -z $lines ]]; then
      echo "coverage: waiver matches no line: $entry"
      broken=1
    fi
    for line in $lines; do
      printf "'\x01f\x02%s\x01l\x02%s\x01\n" "$file" "$line" >>"$out/waived.txt"
    done
  else
    echo "coverage: waiver without a reason or in the wrong form: $entry"
    broken=1
  fi
done < <(cat "$source/dv/coverage_waivers.txt" 2>/dev/null)

# RTL POINTS
mapfile -t rtl_files < <(grep -E '^rtl/.*\.sv$' "$source/rtl/tev.f")
measured=()
for file in "${rtl_files[@]}"; do
  if [[ -n ${file_waived[$file]:-} ]]; then
    points=$(grep -acF "'"$'\x01f\x02'"$file"$'\x01' "$out/merged.dat") || true
    echo "waived file: $file ($points points)"
  else
    measured+=("$file")
  fi
done
printf "'\x01f\x02%s\x01\n" "${measured[@]}" >"$out/files.txt"
grep -aF -f "$out/files.txt" "$out/merged.dat" >"$out/measured.dat" || true
{
  head -n 1 "$out/merged.dat"
  grep -avF -f "$out/waived.txt" "$out/measured.dat" || true
} >"$out/rtl.dat"
read -r waived_points waived_hit < <(grep -aF -f "$out/waived.txt" "$out/measured.dat" |
  awk '{ total++; if ($NF > 0) hit++ } END { print total + 0, hit + 0 }')
echo "waived points: $waived_points"
if ((waived_hit > 0)); then
  grep -aF -f "$out/waived.txt" "$out/measured.dat" | awk -F"'" '$NF + 0 > 0 {
      split($2, field, "\x01"); sub("f\x02", "", field[2]); sub("l\x02", "", field[3])
      print "coverage: waived point hit, so it is reachable: " field[2] ":" field[3]
    }'
  broken=1
fi

# ANNOTATION
(
  cd "$source"
  verilator_coverage --annotate "$out/annotate" --annotate-all --annotate-min 1 \
    "$out/rtl.dat" >"$out/annotate.txt"
)

# REPORT
total_hit=0 total_lines=0
printf '%-34s %7s %7s %7s\n' file hit lines percent
for file in "${measured[@]}"; do
  annotated=$out/annotate/$(basename "$file")
  if [[ ! -f $annotated ]]; then
    printf '%-34s %7s %7s %7s\n' "$file" - - 'no data'
    broken=1
    continue
  fi
  read -r hit lines < <(awk '
    /^[ ~%][0-9][0-9][0-9][0-9][0-9][0-9]/ { lines++; hit += substr($0, 1, 1) == " " }
    END { print hit + 0, lines + 0 }
  ' "$annotated")
  total_hit=$((total_hit + hit))
  total_lines=$((total_lines + lines))
  printf '%-34s %7d %7d %6s%%\n' "$file" "$hit" "$lines" \
    "$(awk -v h="$hit" -v n="$lines" 'BEGIN { printf "%.1f", n ? 100 * h / n : 0 }')"
done

# COVER POINTS
# Cover statements of the RTL and the testbenches, and every bin of the testbench
# covergroups (coverpoint and cross bins), merged over instances. A point is named by
# file, line and its label or bin.
awk -F"'" -v waivers="$out/cover_waivers.txt" '
  BEGIN { while ((getline entry < waivers) > 0) { split(entry, part, " "); waived[part[1] " " part[2]] = 1 } }
  /\x01t\x02(user|covergroup)\x01/ {
    delete point
    fields = split($2, field, "\x01")
    for (i = 2; i <= fields; i++) { split(field[i], pair, "\x02"); point[pair[1]] = pair[2] }
    if (point["f"] == "" || point["l"] == "" || $NF !~ /^ *[0-9]+ *$/) { print "BROKEN " $0; next }
    name = point["t"] == "user" ? point["o"] : point["bin"]
    if ((point["f"] " " name) in waived) {
      used[point["f"] " " name] = 1
      if ($NF + 0 > 0) print "waived cover point hit, so it is reachable: " point["f"] ":" point["l"] " " name
      else waived_total++
      next
    }
    total++
    if ($NF + 0 > 0) hit++
    else print "cover point not hit: " point["f"] ":" point["l"] " " name
  }
  END {
    for (key in waived) if (!(key in used)) print "BROKEN cover waiver matches no point: " key
    print "COVER " hit + 0 " " total + 0 " " waived_total + 0
  }' "$out/merged.dat" >"$out/cover.txt"
grep -v '^COVER ' "$out/cover.txt" || true
if grep -qE '^(BROKEN|waived cover point hit)' "$out/cover.txt"; then
  broken=1
fi
read -r _ cover_hit cover_total cover_waived < <(grep '^COVER ' "$out/cover.txt")
echo "waived cover points: $cover_waived"

percent=$(awk -v h="$total_hit" -v n="$total_lines" 'BEGIN { printf "%.1f", n ? 100 * h / n : 0 }')
echo "TOTAL rtl lines $total_hit/$total_lines, cover points $cover_hit/$cover_total, tests ${#inputs[@]}"
if ((cover_total == 0)); then
  echo "coverage: no cover point in the simulated code, so the cover points are not met"
fi
if [[ $regex != . ]]; then
  echo "coverage: subset of the tests (-k $regex)"
fi
verdict=MISS
if ((broken == 0 && cover_total > 0 && cover_hit == cover_total)) &&
  awk -v p="$percent" -v t="$target" 'BEGIN { exit !(p >= t) }'; then
  verdict=PASS
fi
echo "COVERAGE lines=${percent}% target=${target}% $verdict"
((broken == 0)) || exit 2
[[ $verdict == PASS ]]
