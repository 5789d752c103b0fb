#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : build both testbenches and run the listed tests
# ============================================================================
# Usage: dv/run_tests.sh [-l list] [-j jobs] [-x] [name ...]
# With names, only the listed entries whose test name matches are run. -x
# stops at the first failure that is not a known issue, as GK_FIRST_FAIL=1
# does.
set -u

cd "$(dirname "$0")/.."

list=dv/tests/list.txt
known=dv/tests/known_issues.txt
durations=dv/tests/durations.txt
jobs=2
first_fail=${GK_FIRST_FAIL:-0}
build_dir=${DV_BUILD:-build/dv}
wall_limit=${DV_WALL_LIMIT:-1800}

# Known issues: test build seed check reason. Build is large, small or any,
# seed a number or any, and check the label that the test prints on a
# GK_CHECK FAIL line when that check fails.
declare -A reason
load_known() {
  local name build seed check text status=0
  while read -r name build seed check text; do
    case "$name" in '' | '#'*) continue ;; esac
    if [[ ! "$build" =~ ^(large|small|any)$ || ! "$seed" =~ ^([0-9]+|any)$ ||
      ! "$check" =~ ^[a-z][a-z0-9_]*$ ]]; then
      echo "FAIL setup: cannot parse known issue '$name $build $seed $check'"
      status=1
      continue
    fi
    if [ -z "$text" ]; then
      echo "FAIL setup: known issue '$name $build $seed $check' has no reason"
      status=1
      continue
    fi
    reason["$name/$build/$seed/$check"]=$text
  done < "$known"
  return $status
}

known_reason() {
  local build seed
  for build in "$2" any; do
    for seed in "$3" any; do
      if [ -n "${reason["$1/$build/$seed/$4"]:-}" ]; then
        echo "${reason["$1/$build/$seed/$4"]}"
        return
      fi
    done
  done
}

# Whether any known issue names the run
listed() {
  local key
  for key in "${!reason[@]}"; do
    [[ "$key" =~ ^$1/($2|any)/($3|any)/ ]] && return 0
  done
  return 1
}

# Reasons for a failed run, empty unless the test ended normally and every
# error it counted was a labelled check that a known issue names. The
# simulator's messages after the GK_RESULT line come from the $fatal that
# ends a failed test. Any before it mean an assertion or another error
# outside the test's own count.
waiver() {
  local name=$1 build=$2 seed=$3 log=$4 count labels label why text=""
  count=$(sed -n "s/^GK_RESULT FAIL $name with \([0-9]*\) errors\$/\1/p" "$log")
  [ -n "$count" ] || return
  awk '/^GK_RESULT/ { exit } /%Error|%Fatal/ { found = 1; exit } END { exit !found }' "$log" &&
    return
  labels=$(sed -n 's/^GK_CHECK FAIL \([^ ]*\).*/\1/p' "$log")
  [ "$(grep -c . <<< "$labels")" = "$count" ] || return
  [ "$(grep -c '^\[[0-9]*\] ERROR ' "$log")" = "$count" ] || return
  for label in $(sort -u <<< "$labels"); do
    why=$(known_reason "$name" "$build" "$seed" "$label")
    [ -n "$why" ] || return
    text+="${text:+ }[known issue $label: $why]"
  done
  echo "$text"
}

# ----------------------------------------------------------------------------
# One run, called by the generated makefile: -r name build seed stem stop
# [plusargs]
# ----------------------------------------------------------------------------
# The verdict goes to a result file. The recipe fails only under -x, so that
# make stops starting runs after the first failure.
if [ "${1:-}" = "-r" ]; then
  shift
  name=$1 build=$2 seed=$3 stem=$4 stop=$5
  shift 5
  load_known > /dev/null
  log="$build_dir/logs/$stem.log"
  start=$(date +%s)
  TIMEFORMAT=%U
  { time timeout "$wall_limit" "$build_dir/$build/Vgk_tb_top" +GK_TEST="$name" +GK_SEED="$seed" \
    +verilator+seed+"$seed" +verilator+coverage+file+"${log%.log}.dat" "$@" > "$log" 2>&1; } 2> "$log.cpu"
  code=$?
  seconds="$(($(date +%s) - start))s cpu $(tail -1 "$log.cpu")s"
  if [ $code -eq 0 ] && grep -q "^GK_RESULT PASS" "$log"; then
    line="PASS $name $build $seed $seconds"
  elif [ $code -eq 124 ]; then
    line="FAIL $name $build $seed $seconds wall-clock limit of ${wall_limit}s"
  else
    line="$name $build $seed $seconds exit $code: $(grep -m1 -E '^GK_RESULT|ERROR|%Error' "$log" | cut -c1-120)"
    why=$(waiver "$name" "$build" "$seed" "$log")
    if [ -n "$why" ]; then
      line="KNOWN $line $why"
    else
      line="FAIL $line"
    fi
  fi
  echo "$line" > "${log%.log}.result"
  if [ "$stop" = 1 ] && [ "${line%% *}" = FAIL ]; then
    echo "$line"
    exit 1
  fi
  exit 0
fi

while getopts "l:j:x" option; do
  case $option in
    l) list=$OPTARG ;;
    j) jobs=$OPTARG ;;
    x) first_fail=1 ;;
    *) echo "usage: $0 [-l list] [-j jobs] [-x] [name ...]"; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
filter=("$@")

# ----------------------------------------------------------------------------
# Tools and inputs
# ----------------------------------------------------------------------------
status=0
for tool in verilator make timeout flock; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL setup: $tool not found"
    exit 1
  fi
done
for file in "$list" "$known"; do
  if [ ! -r "$file" ]; then
    echo "FAIL setup: $file missing"
    exit 1
  fi
done
load_known || status=1

# Processor seconds of earlier runs, to start the longest first. The file is
# a copy of the durations.txt that a full run leaves in the build folder.
declare -A cost
if [ -r "$durations" ]; then
  while read -r name build seed seconds; do
    case "$name" in '' | '#'*) continue ;; esac
    cost["$name $build $seed"]=$seconds
  done < "$durations"
fi

# Test list: test build seed [plusargs]. A list may name one test, build
# and seed twice with other plusargs, so every later entry of the same
# three gets its own log stem.
entries=()
declare -A used
declare -A seen
while read -r name build seed extra; do
  case "$name" in '' | '#'*) continue ;; esac
  if [[ ! "$build" =~ ^(large|small)$ || ! "$seed" =~ ^[0-9]+$ ]]; then
    echo "FAIL setup: cannot parse list line '$name $build $seed $extra'"
    status=1
    continue
  fi
  if [ ${#filter[@]} -gt 0 ]; then
    keep=0
    for wanted in "${filter[@]}"; do [ "$wanted" = "$name" ] && keep=1; done
    [ $keep = 1 ] || continue
  fi
  # Without an earlier figure, a large-build run is taken to cost ten small ones
  default=10
  [ "$build" = large ] && default=100
  key="$name $build $seed"
  seen[$key]=$((${seen[$key]:-0} + 1))
  stem="${name}_${build}_${seed}"
  [ "${seen[$key]}" -gt 1 ] && stem+="_${seen[$key]}"
  entries+=("${cost[$key]:-$default} $name $build $seed $stem ${extra:-}")
  used[$build]=1
done < "$list"
if [ ${#entries[@]} -eq 0 ]; then
  echo "FAIL setup: no test matches"
  exit 1
fi

# ----------------------------------------------------------------------------
# Builds and runs through one make, longest runs first
# ----------------------------------------------------------------------------
# The builds run first and the runs start after both, in order. A run that
# waited for its build would be passed over by make and started last, so
# the longest runs would end the list. Under -x the small build runs its
# tests before the large build starts, so a fault that they catch costs no
# large build.
mkdir -p "$build_dir/logs"
rm -f "$build_dir"/logs/*.log "$build_dir"/logs/*.result "$build_dir"/logs/*.cpu "$build_dir"/logs/*.dat
rm -f "$build_dir"/*.built
runs_mk="$build_dir/runs.mk"
mapfile -t ordered < <(printf '%s\n' "${entries[@]}" | sort -s -k1,1nr)
{
  echo ".PHONY: all builds ${!used[*]}"
  printf 'all:'
  for index in "${!ordered[@]}"; do printf ' run%d' "$index"; done
  echo
  echo "builds: ${!used[*]}"
  small_runs=""
  for index in "${!ordered[@]}"; do
    [[ "${ordered[$index]}" == *" small "* ]] && small_runs+=" run$index"
  done
  for build in "${!used[@]}"; do
    if [ "$first_fail" = 1 ] && [ "$build" = large ]; then
      echo "$build:$small_runs"
    else
      echo "$build:"
    fi
    printf '\t+@$(MAKE) -s -f dv/dv.mk DV_BUILD=%s DV_JOBS=%s dv-build-%s && touch %s/%s.built || ' \
      "$build_dir" "$jobs" "$build" "$build_dir" "$build"
    printf '{ echo "FAIL build %s (log in %s/%s.log)"; exit 1; }\n' "$build" "$build_dir" "$build"
  done
  for index in "${!ordered[@]}"; do
    read -r _ name build seed stem extra <<< "${ordered[$index]}"
    if [ "$first_fail" = 1 ]; then
      echo "run$index: $build"
    else
      echo "run$index:"
    fi
    printf '\t@if [ -e %s/%s.built ]; then bash dv/run_tests.sh -r %s %s %s %s %s %s; fi\n' \
      "$build_dir" "$build" "$name" "$build" "$seed" "$stem" "$first_fail" "$extra"
  done
} > "$runs_mk"

# A caller's job server is joined as it is; alone, the make gets its own
if [[ "${MAKEFLAGS:-}" == *jobserver* ]]; then
  parallel=()
else
  parallel=(-j "$jobs")
fi
keep_going=(-k)
[ "$first_fail" = 1 ] && keep_going=()
if [ "$first_fail" != 1 ]; then
  DV_BUILD="$build_dir" make --no-print-directory "${parallel[@]}" -k -f "$runs_mk" builds || true
fi
DV_BUILD="$build_dir" make --no-print-directory "${parallel[@]}" "${keep_going[@]}" -f "$runs_mk" all || true

# ----------------------------------------------------------------------------
# Report, with the measured figures of every run
# ----------------------------------------------------------------------------
passed=0
failed=0
waived=0
new_costs=()
while read -r _ name build seed stem extra; do
  result="$build_dir/logs/$stem.result"
  if [ -s "$result" ]; then
    read -r verdict _ _ _ rest < "$result"
    new_costs+=("$name $build $seed $(sed -n 's/^[0-9]*s cpu \([0-9.]*\)s.*/\1/p' <<< "$rest")")
  else
    verdict=FAIL
    rest="not run (build failed or run stopped)"
  fi
  label="$name $build $seed"
  [ "${seen["$label"]}" -gt 1 ] && label+=" {${extra:-no plusargs}}"
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    note=""
    listed "$name" "$build" "$seed" && note=" (listed as a known issue)"
    echo "PASS $label $rest$note"
  elif [ "$verdict" = KNOWN ]; then
    waived=$((waived + 1))
    echo "KNOWN $label $rest"
  else
    failed=$((failed + 1))
    echo "FAIL $label $rest"
  fi
done < <(printf '%s\n' "${entries[@]}" | sort -k3,3 -k2,2)
for log in "$build_dir"/logs/*.log; do
  [ -e "$log" ] || continue
  grep -h "^GK_FIGURE" "$log" | sed "s#^GK_FIGURE #  $(basename "$log" .log): #"
done
printf '%s\n' "${new_costs[@]}" > "$build_dir/durations.txt"
echo "$passed passed, $failed failed, $waived known issues"
[ $failed -eq 0 ] || status=1
exit $status
