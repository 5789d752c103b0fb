#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : build both testbenches and run the listed tests
# ============================================================================
# Usage: dv/run_tests.sh [-l list] [-j jobs] [name ...]
# With names, only the listed entries whose test name matches are run.
set -u

cd "$(dirname "$0")/.."

list=dv/tests/list.txt
known=dv/tests/known_issues.txt
jobs=2
build_dir=${DV_BUILD:-build/dv}
wall_limit=${DV_WALL_LIMIT:-900}
while getopts "l:j:" option; do
  case $option in
    l) list=$OPTARG ;;
    j) jobs=$OPTARG ;;
    *) echo "usage: $0 [-l list] [-j jobs] [name ...]"; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
filter=("$@")

# ----------------------------------------------------------------------------
# Tools and inputs
# ----------------------------------------------------------------------------
status=0
for tool in verilator make timeout; do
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

# Known issues: test build reason (build is large, small or any)
declare -A reason
while read -r name build text; do
  case "$name" in ''|'#'*) continue ;; esac
  if [ -z "$text" ]; then
    echo "FAIL setup: known issue '$name $build' has no reason"
    status=1
    continue
  fi
  reason["$name/$build"]=$text
done < "$known"

# Test list: test build seed [plusargs]
entries=()
while read -r name build seed extra; do
  case "$name" in ''|'#'*) continue ;; esac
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
  entries+=("$name $build $seed ${extra:-}")
done < "$list"

# ----------------------------------------------------------------------------
# Builds, once per build that the list uses
# ----------------------------------------------------------------------------
mkdir -p "$build_dir/logs"
rm -f "$build_dir"/logs/*.log
declare -A built
for entry in "${entries[@]}"; do
  build=$(echo "$entry" | cut -d' ' -f2)
  [ -n "${built[$build]:-}" ] && continue
  case $build in
    large) target=dv-build-large ;;
    small) target=dv-build-small ;;
  esac
  if make -s -f dv/dv.mk DV_BUILD="$build_dir" DV_JOBS="$jobs" "$target"; then
    built[$build]=ok
  else
    echo "FAIL build $build (log in $build_dir/$build.log)"
    built[$build]=failed
    status=1
  fi
done

# ----------------------------------------------------------------------------
# Runs, at most $jobs at a time
# ----------------------------------------------------------------------------
run_one() {
  local name=$1 build=$2 seed=$3 extra=$4
  local log="$build_dir/logs/${name}_${build}_${seed}.log"
  local binary start end code
  binary="$build_dir/$build/Vgk_tb_top"
  start=$(date +%s)
  # shellcheck disable=SC2086
  timeout "$wall_limit" "$binary" +GK_TEST="$name" +GK_SEED="$seed" +verilator+seed+"$seed" \
    $extra > "$log" 2>&1
  code=$?
  end=$(date +%s)
  if [ $code -eq 0 ] && grep -q "^GK_RESULT PASS" "$log"; then
    echo "PASS $name $build $seed $((end - start))s"
  elif [ $code -eq 124 ]; then
    echo "FAIL $name $build $seed wall-clock limit of ${wall_limit}s"
  else
    echo "FAIL $name $build $seed exit $code: $(grep -m1 -E '^GK_RESULT|ERROR|%Error' "$log" | cut -c1-120)"
  fi
}

results="$build_dir/logs/results.txt"
: > "$results"
running=0
for entry in "${entries[@]}"; do
  read -r name build seed extra <<< "$entry"
  if [ "${built[$build]}" != ok ]; then
    echo "FAIL $name $build $seed not built" >> "$results"
    continue
  fi
  run_one "$name" "$build" "$seed" "${extra:-}" >> "$results" &
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# ----------------------------------------------------------------------------
# Report, with the measured figures of every run
# ----------------------------------------------------------------------------
passed=0
failed=0
waived=0
while read -r verdict name build seed rest; do
  why=${reason["$name/$build"]:-${reason["$name/any"]:-}}
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS $name $build $seed $rest${why:+ (listed as a known issue)}"
  elif [ -n "$why" ]; then
    waived=$((waived + 1))
    echo "KNOWN $name $build $seed $rest [known issue: $why]"
  else
    failed=$((failed + 1))
    echo "FAIL $name $build $seed $rest"
  fi
done < <(sort -k2,2 -k1,1 "$results")
for log in "$build_dir"/logs/*.log; do
  [ -e "$log" ] || continue
  grep -h "^GK_FIGURE" "$log" | sed "s#^GK_FIGURE #  $(basename "$log" .log): #"
done
echo "$passed passed, $failed failed, $waived known issues"
[ $failed -eq 0 ] || status=1
exit $status
