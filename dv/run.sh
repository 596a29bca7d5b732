#!/usr/bin/env bash
set -euo pipefail

usage() {
  cat <<'EOF'
usage: dv/run.sh [-k REGEX] [-j JOBS] [-n] [-b]
  -k REGEX  run only tests whose name matches REGEX (grep -E)
  -j JOBS   parallel builds and runs (default: nproc)
  -n        list the tests in the order they would start, and stop
  -b        build the testbenches of the tests, and stop
Each line of dv/<area>/tests.list is "<name> <filelist> <top> [timeout=S] [+plusargs]".
Every (filelist, top) is built once into $BUILD_DIR/sim/<top>/ (BUILD_DIR=build).
A test passes if it prints "PASS <name>" and exits 0 within TEST_TIMEOUT
seconds (default 600), or within its own timeout=S if that is longer. Tests get +TEST_NAME=<name> and a fixed random initial
state. A failing test named in dv/known_issues.list ("<name> <reason>") is
reported as XFAIL; a listed test that passes is XPASS and fails the run.
The testbenches compile their C++ without optimization, except those named in
OPTIMIZED_TOPS (default tb_top), which keep -Os. VERILATOR_EXTRA_FLAGS is added to every
Verilator build after these options. With COVERAGE_DIR set,
each test writes its coverage data to COVERAGE_DIR/<name>.dat.
Tests start longest first: the tests in LONG_TESTS, then tests with no time
recorded in $BUILD_DIR/sim/durations (in list order), then the others by the
time each took in its last run there. The report keeps list order.
EOF
}

cd "$(dirname "$0")/.."
regex='.'
jobs=$(nproc)
dry_run=0 build_only=0
while getopts 'k:j:nbh' opt; do
  case $opt in
    k) regex=$OPTARG ;;
    j) jobs=$OPTARG ;;
    n) dry_run=1 ;;
    b) build_only=1 ;;
    *) usage; exit 2 ;;
  esac
done

sim=${BUILD_DIR:-build}/sim
export SIM=$sim LOGS=$sim/logs RESULTS=$sim/results TIMES=$sim/times
export TEST_TIMEOUT=${TEST_TIMEOUT:-600} BUILD_TIMEOUT=${BUILD_TIMEOUT:-1200}
export OPTIMIZED_TOPS=${OPTIMIZED_TOPS-tb_top}
known_list=${KNOWN_ISSUES:-dv/known_issues.list}
durations=$sim/durations
# Tests that take several minutes each, longest first, for a build folder without
# recorded times.
long_tests=(${LONG_TESTS-top_target_dead_time top_target_page_eff})
mkdir -p "$LOGS" "$RESULTS" "$TIMES"

# COMPILER CACHE
# Every testbench compiles the same Verilator runtime, and a rebuild after a small
# change repeats many compiles. ccache caches a compile that uses a precompiled
# header only with these sloppiness settings, and it would otherwise refuse the
# generated headers as written too recently.
if [[ -z ${OBJCACHE+set} ]] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$(cd "${BUILD_DIR:-build}" && pwd)/ccache}
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

# TEST LIST
tests=()
declare -A seen=() build_of_top=()
for list in dv/*/tests.list; do
  [[ -e $list ]] || continue
  while read -r name filelist top rest; do
    [[ -z ${name:-} || $name == \#* ]] && continue
    [[ $name =~ $regex ]] || continue
    if [[ -n ${seen[$name]:-} ]]; then
      echo "dv/run.sh: test $name listed twice" >&2
      exit 2
    fi
    seen[$name]=1
    if [[ -n ${build_of_top[$top]:-} && ${build_of_top[$top]} != "$filelist" ]]; then
      echo "dv/run.sh: top $top is built from two file lists" >&2
      exit 2
    fi
    build_of_top[$top]=$filelist
    tests+=("$name $filelist $top ${rest:-}")
  done <"$list"
done

# START ORDER
declare -A recorded=() entry_of=()
if [[ -f $durations ]]; then
  while read -r name seconds; do
    [[ -n ${name:-} && $seconds =~ ^[0-9]+(\.[0-9]+)?$ ]] && recorded[$name]=$seconds
  done <"$durations"
fi
for entry in "${tests[@]}"; do
  entry_of[${entry%% *}]=$entry
done
order=()
for name in "${long_tests[@]}"; do
  if [[ -n ${entry_of[$name]:-} ]]; then
    order+=("${entry_of[$name]}")
    unset "entry_of[$name]"
  fi
done
for entry in "${tests[@]}"; do
  name=${entry%% *}
  [[ -n ${entry_of[$name]:-} && -z ${recorded[$name]:-} ]] && order+=("$entry")
done
while read -r _ name; do
  [[ -n ${entry_of[$name]:-} ]] && order+=("${entry_of[$name]}")
done < <(for entry in "${tests[@]}"; do
  name=${entry%% *}
  [[ -n ${entry_of[$name]:-} && -n ${recorded[$name]:-} ]] && echo "${recorded[$name]} $name"
done | sort -s -k1,1gr)

if ((dry_run)); then
  for entry in "${order[@]}"; do
    name=${entry%% *}
    echo "$name ${recorded[$name]:--}"
  done
  exit 0
fi

for entry in "${tests[@]}"; do
  rm -f "$RESULTS/${entry%% *}" "$TIMES/${entry%% *}"
done

# BUILDS
# Most unit tests run for milliseconds and the longest for about a minute, so their
# testbenches compile at -O0. Against -O1 that takes 40 to 60 % less CPU time and
# makes the tests four to six times slower, which costs less in all. The
# testbenches in OPTIMIZED_TOPS keep -Os for their long tests.
# Verilator unrolls a loop of up to 30,000 statements by default, which copies the
# inlined tasks of the testbench loops many times over. The limit is set at 8,000,
# the lowest tried at which every loop of the RTL is still unrolled as before, so
# the generated code of the design does not change and the top-level testbench
# has a quarter less C++ to compile.
build_one() {
  local filelist=$1 top=$2 build_jobs=$3 log=$LOGS/build_$2.log rc=0 opt=()
  [[ " $OPTIMIZED_TOPS " == *" $top "* ]] || opt=(-MAKEFLAGS OPT_FAST=-O0)
  rm -f "$SIM/$top.built"
  timeout -k 10 "$BUILD_TIMEOUT" verilator --binary --timing --assert -Wno-fatal -O2 \
    --x-assign unique --x-initial unique --unroll-stmts 8000 --build-jobs "$build_jobs" \
    "${opt[@]}" ${VERILATOR_EXTRA_FLAGS:-} \
    --top-module "$top" -f "$filelist" --Mdir "$SIM/$top" >"$log" 2>&1 </dev/null || rc=$?
  case $rc in
    0) touch "$SIM/$top.built" ;;
    124 | 137) echo "build timeout" >"$SIM/$top.failed" ;;
    *) echo "build error, see $log" >"$SIM/$top.failed" ;;
  esac
}
export -f build_one

# The testbenches build in the start order of their tests, so the top-level one,
# which takes longest, starts first.
tops=()
declare -A queued=()
for entry in "${order[@]}"; do
  read -r _ _ top _ <<<"$entry"
  [[ -n ${queued[$top]:-} ]] && continue
  queued[$top]=1
  tops+=("$top")
done
if ((${#tops[@]} > 0)); then
  parallel=$((${#tops[@]} < jobs ? ${#tops[@]} : jobs))
  # Each build compiles on two cores. Verilator groups the C++ into as many files
  # as it has jobs, and more groups take more CPU time: the coverage build of
  # tb_top took 14.3 core-minutes in four groups and 11.0 in two. On one job it
  # is a single compile of over 15 minutes.
  build_jobs=$((jobs > 1 ? 2 : 1))
  for top in "${tops[@]}"; do
    printf '%s\n%s\n%s\n' "${build_of_top[$top]}" "$top" "$build_jobs"
  done | xargs -d '\n' -n 3 -P "$parallel" bash -c 'build_one "$@"' _
fi

if ((build_only)); then
  status=0
  for top in "${tops[@]}"; do
    if [[ -e $SIM/$top.built ]]; then
      echo "BUILT $top"
    else
      echo "FAIL $top ($(cat "$SIM/$top.failed" 2>/dev/null || echo 'build missing'))"
      status=1
    fi
  done
  exit $status
fi

# RUNS
# The result file holds PASS or FAIL and a short reason.
run_one() {
  local name=$1 top=$3 log=$LOGS/$1.log rc=0 reason coverage=() start=${EPOCHREALTIME/[.,]/} took
  local limit=$TEST_TIMEOUT
  shift 3
  # A test's own limit in its list line replaces a shorter TEST_TIMEOUT.
  if [[ ${1:-} =~ ^timeout=([0-9]+)$ ]]; then
    ((BASH_REMATCH[1] > limit)) && limit=${BASH_REMATCH[1]}
    shift
  fi
  if [[ -n ${COVERAGE_DIR:-} ]]; then
    coverage=(+verilator+coverage+file+"$COVERAGE_DIR/$name.dat")
  fi
  if [[ ! -e $SIM/$top.built ]]; then
    echo "FAIL $(cat "$SIM/$top.failed" 2>/dev/null || echo 'build missing')" >"$RESULTS/$name"
    return
  fi
  timeout -k 10 "$limit" "$SIM/$top/V$top" +TEST_NAME="$name" \
    +verilator+seed+1 +verilator+rand+reset+2 ${coverage[@]+"${coverage[@]}"} "$@" >"$log" 2>&1 </dev/null || rc=$?
  took=$((${EPOCHREALTIME/[.,]/} - start))
  printf '%d.%03d\n' $((took / 1000000)) $((took / 1000 % 1000)) >"$TIMES/$name"
  if ((rc == 124 || rc == 137)); then
    reason="timeout after ${limit}s"
  elif ((rc == 0)) && grep -qx "PASS $name" "$log" && ! grep -q '^FAIL ' "$log"; then
    echo PASS >"$RESULTS/$name"
    return
  elif reason=$(grep -m1 '^FAIL ' "$log"); then
    reason=${reason#"FAIL $name: "}
  elif reason=$(grep -m1 '%Error' "$log"); then
    :
  elif ((rc != 0)); then
    reason="exit status $rc"
  else
    reason="no PASS $name line"
  fi
  echo "FAIL ${reason:0:120}" >"$RESULTS/$name"
}
export -f run_one

if ((${#order[@]} > 0)); then
  printf '%s\n' "${order[@]}" | xargs -d '\n' -n 1 -P "$jobs" bash -c 'run_one $1' _
fi

# RUN TIMES
# The times of this run replace those recorded for the same tests.
for entry in "${tests[@]}"; do
  name=${entry%% *}
  read -r seconds 2>/dev/null <"$TIMES/$name" && recorded[$name]=$seconds
done
for name in "${!recorded[@]}"; do
  echo "$name ${recorded[$name]}"
done | sort >"$durations.new"
mv "$durations.new" "$durations"

# REPORT
declare -A known=()
if [[ -f $known_list ]]; then
  while read -r name _; do
    [[ -z ${name:-} || $name == \#* ]] && continue
    known[$name]=1
  done <"$known_list"
fi

passed=0 failed=0 xfailed=0
for entry in "${tests[@]}"; do
  name=${entry%% *}
  read -r verdict reason <"$RESULTS/$name" || verdict=FAIL reason="no result"
  if [[ $verdict == PASS && -n ${known[$name]:-} ]]; then
    echo "XPASS $name (listed in $known_list)"
    failed=$((failed + 1))
  elif [[ $verdict == PASS ]]; then
    echo "PASS $name"
    passed=$((passed + 1))
  elif [[ -n ${known[$name]:-} ]]; then
    echo "XFAIL $name ($reason)"
    xfailed=$((xfailed + 1))
  else
    echo "FAIL $name ($reason)"
    failed=$((failed + 1))
  fi
done

((xfailed > 0)) && echo "$xfailed xfail"
echo "$passed passed, $failed failed"
((failed == 0 && passed + xfailed > 0))
