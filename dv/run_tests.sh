#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : parallel test runner with known-issue accounting
# =============================================================================
#
# Usage: run_tests.sh [-j JOBS] [-t SECONDS] [-l LOGDIR] [-k KNOWN] [-w TIMES] [-c COVDIR] TEST...
#
# Every test runs as 'make test.<name>' under a wall-clock limit, from one
# parallel make that also builds the models. Exit code 77 marks a skipped
# test, whose reason is the last line of its log. The script fails if any
# test that is not in the known-issues file fails. TIMES holds the wall and
# processor seconds of an earlier run, and the tests that took the most
# processor time are started first. The times of this run are written to
# LOGDIR/times.txt. With -c, COVDIR is emptied first, every run writes its
# coverage data there (<test>.dat, and <test>.cover for the top-level
# harness), and COVDIR/results.txt lists every test of the run with its exit
# code for make coverage. The report ends with the processor time of the
# model builds of TEST_BUILD and of the unit and top-level runs.

set -uo pipefail

jobs=$(nproc)
limit=600
logs=build/logs/test
known=dv/known_issues.txt
times=
covdir=

while getopts "j:t:l:k:w:c:" option; do
  case "$option" in
    j) jobs=$OPTARG ;;
    t) limit=$OPTARG ;;
    l) logs=$OPTARG ;;
    k) known=$OPTARG ;;
    w) times=$OPTARG ;;
    c) covdir=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))

if [ $# -eq 0 ]; then
  echo "run_tests: no tests given" >&2
  exit 2
fi

# -----------------------------------------------------------------------------
# Known issues: one test name and its reason per line
# -----------------------------------------------------------------------------
declare -A reason=()
if [ ! -f "$known" ]; then
  echo "run_tests: known-issues file $known is missing" >&2
  exit 2
fi
while read -r name text; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  if [ -z "$text" ]; then
    echo "run_tests: $known: $name has no reason" >&2
    exit 2
  fi
  reason[$name]=$text
done < "$known"

# -----------------------------------------------------------------------------
# Order
# -----------------------------------------------------------------------------
# Longest first, so the last tests to start are short. Processor time is
# used because wall time depends on the load. A test without an earlier time
# may be long, so it goes before all others.
tests=("$@")
if [ -n "$times" ]; then
  if [ ! -f "$times" ]; then
    echo "run_tests: times file $times is missing" >&2
    exit 2
  fi
  declare -A took=()
  while read -r name wall cpu _; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    took[$name]=${cpu:-$wall}
  done < "$times"
  mapfile -t ordered < <(for name in "$@"; do echo "${took[$name]:-999999} $name"; done |
    sort -s -k1,1nr | cut -d' ' -f2)
  set -- "${ordered[@]}"
fi

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
mkdir -p "$logs"
for name in "$@"; do
  rm -f "$logs/$name.log" "$logs/$name.rc"
done
cover_run=()
if [ -n "$covdir" ]; then
  rm -rf "$covdir"
  mkdir -p "$covdir"
  cover_run=("COV_RUN=$(cd "$covdir" && pwd)")
fi
since="$logs/.started"
touch "$since"

# One make builds every model and runs every test, and the compiles share
# the machine's cores through the job server. Make starts the first run only
# once it has started every build, so the tests given first should be those
# whose model takes longest. Each run is 'make test.<name>' under the time
# limit, and writes its exit code and seconds to <name>.rc beside its log.
# The whole make may take three test limits plus one per test and job.
start=$SECONDS
whole=$((3 * limit + limit * ($# + jobs - 1) / jobs))
timeout -k 10 "$whole" make --no-print-directory -s -k -j "$jobs" RUN_LOGS="$logs" TEST_TIMEOUT="$limit" \
  "${cover_run[@]}" $(printf 'run.%s ' "$@") > "$logs/make.log" 2>&1 || true
echo "builds and runs took $((SECONDS - start)) s, log $logs/make.log"

# A test whose build failed, or that has no run target, runs once more alone,
# so its log shows the failure
for name in "${tests[@]}"; do
  if [ ! -f "$logs/$name.rc" ]; then
    test_start=$SECONDS
    timeout -k 10 "$limit" make --no-print-directory -s "test.$name" > "$logs/$name.log" 2>&1
    echo "$? $((SECONDS - test_start)) 0" > "$logs/$name.rc"
  fi
done

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
passed=0
failed=0
skipped=0
unexpected=0
wall_total=0
cpu_total=0
cpu_top=0
: > "$logs/times.txt"
[ -z "$covdir" ] || : > "$covdir/results.txt"
for name in "${tests[@]}"; do
  read -r rc seconds cpu < "$logs/$name.rc" 2> /dev/null || { rc=255; seconds=0; cpu=0; }
  cpu=${cpu:-0}
  wall_total=$((wall_total + seconds))
  echo "$name $seconds $cpu" >> "$logs/times.txt"
  [ -z "$covdir" ] || echo "$name $rc" >> "$covdir/results.txt"
  cpu_total=$((cpu_total + cpu))
  [[ "$name" != top_* ]] || cpu_top=$((cpu_top + cpu))
  known_reason=${reason[$name]:-}
  if [ "$rc" -eq 77 ]; then
    skipped=$((skipped + 1))
    printf 'SKIP   %-40s %4ss %5ss cpu  %s\n' "$name" "$seconds" "$cpu" "$(tail -n 1 "$logs/$name.log")"
  elif [ "$rc" -eq 0 ]; then
    passed=$((passed + 1))
    if [ -n "$known_reason" ]; then
      printf 'XPASS  %-40s %4ss %5ss cpu  listed as a known issue: %s\n' "$name" "$seconds" "$cpu" "$known_reason"
    else
      printf 'PASS   %-40s %4ss %5ss cpu\n' "$name" "$seconds" "$cpu"
    fi
  else
    failed=$((failed + 1))
    cause="exit $rc"
    [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ] && cause="timed out after ${limit}s"
    if [ -n "$known_reason" ]; then
      printf 'XFAIL  %-40s %4ss %5ss cpu  %s (known issue: %s)\n' "$name" "$seconds" "$cpu" "$cause" "$known_reason"
    else
      unexpected=$((unexpected + 1))
      printf 'FAIL   %-40s %4ss %5ss cpu  %s, log %s\n' "$name" "$seconds" "$cpu" "$cause" "$logs/$name.log"
      tail -n 15 "$logs/$name.log" | sed 's/^/       | /'
    fi
  fi
done

summary="$passed passed, $failed failed"
[ "$skipped" -gt 0 ] && summary="$summary, $skipped skipped"
echo "$summary"
echo "test runs took $wall_total s and $cpu_total s of processor time, builds not included"
# verilate.py ends each build log with the build's processor time
builds=$(find "${TEST_BUILD:-build/test}" -maxdepth 2 -name build.log -newer "$since" \
  -exec grep -H 'verilate: model built in' {} + 2> /dev/null |
  awk '{ n++; cpu = $(NF - 4); if ($1 ~ /\/top_[^\/]*\/build.log/) { tn++; top += cpu } else unit += cpu }
       END { printf "%d unit models %.0f s, %d top-level models %.0f s", n - tn, unit, tn, top }')
echo "processor time: model builds: $builds; unit test runs $((cpu_total - cpu_top)) s, top-level test runs $cpu_top s"
[ "$unexpected" -eq 0 ]
