#!/usr/bin/env bash
# ============================================================================
# run.sh : lint and run the NT buffer unit tests
# ============================================================================
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/nt"
mkdir -p "$build"
cd "$root" || exit 1

failures=0
fail() {
  echo "FAIL $*"
  failures=$((failures + 1))
  if [ "${GK_FIRST_FAIL:-0}" = 1 ]; then exit 1; fi
}

for tool in verilator slang; do
  command -v "$tool" > /dev/null || { echo "FAIL $tool not found"; exit 1; }
done

rtl_files="rtl/lib/gk_prio_enc.v rtl/lib/gk_fifo.v rtl/lib/gk_ram_1r1w.v rtl/lib/gk_ram_1r1w_tiles.v
  rtl/nt/gk_nt_lru.v rtl/nt/gk_nt_tags.v rtl/nt/gk_nt_store.v rtl/nt/gk_nt_buffer.v"
hint_file="rtl/tag/gk_tag_hint.v"
checker_files="rtl/checkers/gk_nt_buffer_chk.sv rtl/checkers/gk_tag_hint_chk.sv"

# ============================================================================
# Lint, both builds
# ============================================================================
for build_name in large small; do
  define=""
  [ "$build_name" = small ] && define="-DGK_BUILD_SMALL"
  # shellcheck disable=SC2086
  if ! verilator --lint-only -Wall $define -Irtl/include $rtl_files \
      --top-module gk_nt_buffer > "$build/lint_verilator_$build_name.log" 2>&1; then
    fail "verilator lint $build_name (build/nt/lint_verilator_$build_name.log)"
  fi
  # shellcheck disable=SC2086
  if ! slang $define -Wextra -Irtl/include $rtl_files --top gk_nt_buffer \
      > "$build/lint_slang_$build_name.log" 2>&1 ||
      ! grep -q "0 errors, 0 warnings" "$build/lint_slang_$build_name.log"; then
    fail "slang $build_name (build/nt/lint_slang_$build_name.log)"
  fi
done

# ============================================================================
# Simulation, both builds
# ============================================================================
tests="random:1 random:5 random:9 pair:3 maint_race:1 visit_race:1 visit_starve:1 hint_burst:1 hint_burst:2 move_burst:4"
for build_name in large small; do
  define=""
  [ "$build_name" = small ] && define="-DGK_BUILD_SMALL"
  obj="$build/obj_$build_name"
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -j 2 --build-jobs 2 \
      -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -Wno-fatal -Wno-lint -Wno-style \
      $define -Irtl/include --top-module tb_gk_nt -Mdir "$obj" \
      $rtl_files $hint_file $checker_files dv/unit/nt/tb_gk_nt.sv \
      > "$build/build_$build_name.log" 2>&1; then
    fail "build $build_name (build/nt/build_$build_name.log)"
    continue
  fi
  for test in $tests; do
    name=${test%%:*}
    seed=${test##*:}
    log="$build/${name}_${seed}_$build_name.log"
    timeout 600 "$obj/Vtb_gk_nt" +test="$name" +seed="$seed" > "$log" 2>&1
    status=$?
    if [ $status -ne 0 ] || ! grep -q "^PASS" "$log"; then
      fail "$name seed $seed $build_name (build/nt/${name}_${seed}_$build_name.log)"
    else
      echo "PASS $name seed $seed $build_name: $(grep ' fills, ' "$log")"
    fi
  done
done

if [ $failures -ne 0 ]; then
  echo "FAIL NT buffer: $failures failure(s)"
  exit 1
fi
echo "PASS NT buffer"
