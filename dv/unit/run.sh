#!/usr/bin/env bash
# ============================================================================
# run.sh : lint, build and run one unit testbench
# ============================================================================
# Usage: dv/unit/run.sh <unit>
# The steps come from dv/unit/<unit>/list.txt, one a line:
#   files   <design sources and file lists>
#   tb      <testbench and checker sources, builds only>
#   slang   <extra slang flags of the lint steps>
#   lint    <top> [flags]           Verilator -Wall and slang
#   elab    <top> [flags]           slang alone
#   macro   <top> <width> <depth> <address bits> <count> <macro>
#   build   <name> <top> [flags]    Verilator --binary
#   run     <name> [plusargs]
#   pass    <pattern of the pass line>
#   show    <pattern of the summary line>
#   timeout <seconds per run>
#   turns                           builds take turns with other copies
# GK_FIRST_FAIL=1 stops at the first failure. GK_NO_LINT=1 skips the lint,
# elab and macro steps, which the mutant runs do because a mutant that
# fails them has not been caught by a test.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1

unit=${1:-}
list="dv/unit/$unit/list.txt"
if [ -z "$unit" ] || [ ! -r "$list" ]; then
  echo "FAIL setup: no unit list dv/unit/${unit:-<unit>}/list.txt"
  exit 1
fi
out="build/unit/$unit"
mkdir -p "$out"

failures=0
fail() {
  echo "FAIL $*"
  failures=$((failures + 1))
  if [ "${GK_FIRST_FAIL:-0}" = 1 ]; then
    echo "FAIL $unit: stopped at the first failure"
    exit 1
  fi
}

for tool in verilator slang timeout; do
  command -v "$tool" > /dev/null || { echo "FAIL setup: $tool not found"; exit 1; }
done

# ----------------------------------------------------------------------------
# List
# ----------------------------------------------------------------------------
# Words with wildcards are expanded against the repository, and one that
# matches no file stops the run
add_words() {
  local -n target=$1
  local word matches
  shift
  for word in "$@"; do
    if [[ "$word" == *[*?]* ]]; then
      mapfile -t matches < <(compgen -G "$word")
      if [ "${#matches[@]}" -eq 0 ]; then
        echo "FAIL setup: $list: $word matches no file"
        exit 1
      fi
      target+=("${matches[@]}")
    else
      target+=("$word")
    fi
  done
}

files=()
tb=()
slang_flags=()
steps=()
pass="^PASS"
show=""
limit=600
turns=0
while read -r key rest; do
  case "$key" in '' | '#'*) continue ;; esac
  read -ra words <<< "$rest"
  case "$key" in
    files) add_words files "${words[@]}" ;;
    tb) add_words tb "${words[@]}" ;;
    slang) slang_flags+=("${words[@]}") ;;
    pass) pass=$rest ;;
    show) show=$rest ;;
    timeout) limit=$rest ;;
    turns) turns=1 ;;
    lint | elab | macro | build | run) steps+=("$key $rest") ;;
    *)
      echo "FAIL setup: $list: cannot parse '$key $rest'"
      exit 1
      ;;
  esac
done < "$list"
[ "${#files[@]}" -gt 0 ] || { echo "FAIL setup: $list names no files"; exit 1; }
[ "${#steps[@]}" -gt 0 ] || { echo "FAIL setup: $list names no steps"; exit 1; }

# ----------------------------------------------------------------------------
# Steps
# ----------------------------------------------------------------------------
# Verilator control files are passed to Verilator only
slang_only() {
  local word
  for word in "$@"; do
    [[ "$word" == *.vlt ]] || echo "$word"
  done
}

lint_step() {
  local top=$1 tag
  shift
  tag=$(echo "$top $*" | tr -c 'A-Za-z0-9_\n' '_' | cut -c1-80)
  if ! verilator --lint-only -Wall "$@" "${files[@]}" --top-module "$top" \
    > "$out/lint_$tag.log" 2>&1; then
    fail "verilator lint $unit $top $* ($out/lint_$tag.log)"
  fi
  elab_step "$top" $(slang_only "$@")
}

elab_step() {
  local top=$1 tag
  shift
  tag=$(echo "$top $*" | tr -c 'A-Za-z0-9_\n' '_' | cut -c1-80)
  if ! slang -q "${slang_flags[@]}" "$@" "${files[@]}" --top "$top" > "$out/slang_$tag.log" 2>&1; then
    fail "slang $unit $top $* ($out/slang_$tag.log)"
  fi
}

# Yosys must map the RAM wrapper onto the expected number of macros, which
# are read as black boxes cut from the simulation models
macro_step() {
  local top=$1 width=$2 depth=$3 address=$4 count=$5 macro=$6 log model
  command -v yosys > /dev/null || { fail "setup: yosys not found"; return; }
  mkdir -p "$out/blackbox"
  for model in dv/unit/lib/asap7/fake*.sv; do
    { echo "(* blackbox *)"; sed -n '/^module/,/^);/p' "$model"; echo "endmodule"; } \
      > "$out/blackbox/$(basename "$model")"
  done
  log="$out/yosys_${top}_${width}x$depth.log"
  if ! yosys -p "read_slang -DSYNTHESIS -Irtl/include $out/blackbox/*.sv ${files[*]} \
      --top $top -G WIDTH=$width -G DEPTH=$depth -G ADDR_W=$address; hierarchy -top $top; proc; \
      flatten; opt -fast; check -assert; stat" > "$log" 2>&1; then
    fail "yosys $unit $top ${width}x$depth ($log)"
  elif ! grep -Eq "^ +$count +$macro\$" "$log"; then
    fail "yosys $unit $top ${width}x$depth did not use $count $macro ($log)"
  fi
}

# A unit marked turns builds under one lock shared by every copy of the
# repository that the mutants use (GK_BUILD_LOCKS names its folder), so that
# no two of its builds compile at once and exhaust the memory
lock=()
if [ "$turns" = 1 ]; then
  locks="${GK_BUILD_LOCKS:-$root/build/locks}"
  mkdir -p "$locks"
  lock=(flock "$locks/unit-$unit")
fi

declare -A top_of
build_step() {
  local name=$1 top=$2
  shift 2
  rm -rf "$out/obj_$name"
  if "${lock[@]}" verilator --binary --timing --assert -j 2 --build-jobs 2 "$@" -Mdir "$out/obj_$name" \
    --top-module "$top" -o "$top" "${files[@]}" "${tb[@]}" > "$out/build_$name.log" 2>&1; then
    top_of[$name]=$top
  else
    fail "build $unit $name ($out/build_$name.log)"
  fi
}

run_step() {
  local name=$1 log summary
  shift
  if [ -z "${top_of[$name]:-}" ]; then
    fail "run $unit $name $*: not built"
    return
  fi
  log="$out/run_$(echo "$name $*" | tr -c 'A-Za-z0-9_\n' '_' | cut -c1-80).log"
  timeout "$limit" "$out/obj_$name/${top_of[$name]}" "$@" > "$log" 2>&1
  local code=$?
  if [ $code -ne 0 ] || ! grep -Eq "$pass" "$log"; then
    fail "run $unit $name $* (exit $code, $log)"
    grep -m 5 -E '^(ERROR|FAIL)|%Error|Assertion' "$log"
    return
  fi
  summary=$(grep -m 1 -E "${show:-$pass}" "$log")
  echo "PASS $unit $name $*: $summary"
}

for step in "${steps[@]}"; do
  read -ra words <<< "$step"
  case "${words[0]}" in
    lint | elab | macro) [ "${GK_NO_LINT:-0}" = 1 ] && continue ;;
  esac
  "${words[0]}_step" "${words[@]:1}"
done

if [ "$failures" -ne 0 ]; then
  echo "FAIL $unit: $failures failure(s)"
  exit 1
fi
echo "PASS $unit"
