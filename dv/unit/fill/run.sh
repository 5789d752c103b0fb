#!/usr/bin/env bash
# ============================================================================
# run.sh : lint and run the fill engine unit tests
# ============================================================================
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/fill"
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

rtl_files="rtl/lib/gk_prio_enc.v rtl/lib/gk_rr_arb.v rtl/lib/gk_ram_1r1w.v
  rtl/lib/gk_ram_1r1w_tiles.v rtl/fill/gk_fill_queue.v rtl/fill/gk_fill_slots.v
  rtl/fill/gk_fill_store.v rtl/fill/gk_fill_reader.v rtl/fill/gk_fill_forward.v rtl/fill/gk_fill_data.v
  rtl/fill/gk_fill_report.v rtl/fill/gk_fill_pending.v rtl/fill/gk_fill_dslot.v rtl/lib/gk_fifo.v
  rtl/fill/gk_fill_pop.v rtl/fill/gk_fill_table.v rtl/fill/gk_fill_issue.v rtl/fill/gk_fill_search.v
  rtl/fill/gk_fill_fixup.v rtl/fill/gk_fill_engine.v"
checker_files="rtl/checkers/gk_fill_engine_chk.sv"

# ============================================================================
# Lint, both builds
# ============================================================================
for build_name in large small; do
  define=""
  [ "$build_name" = small ] && define="-DGK_BUILD_SMALL"
  # shellcheck disable=SC2086
  if ! verilator --lint-only -Wall $define -Irtl/include $rtl_files \
      --top-module gk_fill_engine > "$build/lint_verilator_$build_name.log" 2>&1; then
    fail "verilator lint $build_name (build/fill/lint_verilator_$build_name.log)"
  fi
  # shellcheck disable=SC2086
  if ! slang $define -Wextra -Irtl/include $rtl_files --top gk_fill_engine \
      > "$build/lint_slang_$build_name.log" 2>&1 ||
      ! grep -q "0 errors, 0 warnings" "$build/lint_slang_$build_name.log"; then
    fail "slang $build_name (build/fill/lint_slang_$build_name.log)"
  fi
done

# ============================================================================
# Simulation, both builds
# ============================================================================
tests="random:1 random:7 errors:3 busy:5 waw:9 drain:11 reset:13"
for build_name in large small; do
  define=""
  [ "$build_name" = small ] && define="-DGK_BUILD_SMALL"
  obj="$build/obj_$build_name"
  # Unrolled buffer loops make large C++ files, so they are split and built
  # without optimization to keep the build short.
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -j 2 --build-jobs 2 --output-split 30000 \
      -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -Wno-fatal -Wno-lint -Wno-style \
      $define -Irtl/include --top-module tb_gk_fill -Mdir "$obj" \
      $rtl_files $checker_files dv/unit/fill/tb_gk_fill.sv \
      > "$build/build_$build_name.log" 2>&1; then
    fail "build $build_name (build/fill/build_$build_name.log)"
    continue
  fi
  for test in $tests; do
    name=${test%%:*}
    seed=${test##*:}
    log="$build/${name}_${seed}_$build_name.log"
    timeout 600 "$obj/Vtb_gk_fill" +test="$name" +seed="$seed" > "$log" 2>&1
    status=$?
    if [ $status -ne 0 ] || ! grep -q "^PASS" "$log"; then
      fail "$name seed $seed $build_name (build/fill/${name}_${seed}_$build_name.log)"
    else
      echo "PASS $name seed $seed $build_name: $(grep ' ops, ' "$log")"
    fi
  done
done

if [ $failures -ne 0 ]; then
  echo "FAIL fill engine: $failures failure(s)"
  exit 1
fi
echo "PASS fill engine"
