#!/usr/bin/env bash
# ============================================================================
# run.sh : lint and run the tag bank and capacity unit tests
# ============================================================================
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/tag"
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

# ============================================================================
# Lint, both builds
# ============================================================================
for variant in large small; do
  defines=""
  [ "$variant" = small ] && defines="-DGK_BUILD_SMALL"
  for module in gk_tag_bank gk_capacity; do
    log="$build/lint_${module}_$variant.log"
    if ! verilator --lint-only -Wall $defines dv/unit/tag/lint.vlt -f dv/unit/tag/rtl.f \
        --top-module "$module" \
        > "$log" 2>&1; then
      fail "verilator lint $module $variant (build/tag/$(basename "$log"))"
    fi
    log="$build/slang_${module}_$variant.log"
    if ! slang -q -Wextra $defines -f dv/unit/tag/rtl.f --top "$module" > "$log" 2>&1; then
      fail "slang $module $variant (build/tag/$(basename "$log"))"
    fi
  done
done

# ============================================================================
# Simulation, both builds
# ============================================================================
run_test() {
  local top=$1
  local variant=$2
  local seed=$3
  shift 3
  local obj="$build/obj_${top}_$variant"
  local log="$build/run_${top}_${variant}_$seed.log"
  if [ ! -x "$obj/$top" ]; then
    rm -rf "$obj"
    if ! verilator --binary --timing --assert -j 2 --build-jobs 2 "$@" -Mdir "$obj" \
        --top-module "$top" -o "$top" -f dv/unit/tag/rtl.f rtl/checkers/gk_tag_bank_chk.sv \
        rtl/checkers/gk_capacity_chk.sv +incdir+dv/unit/tag "dv/unit/tag/$top.sv" \
        > "$build/build_${top}_$variant.log" 2>&1; then
      fail "build $top $variant (build/tag/build_${top}_$variant.log)"
      return
    fi
  fi
  if ! timeout 600 "$obj/$top" +seed="$seed" > "$log" 2>&1; then
    fail "run $top $variant seed $seed (build/tag/$(basename "$log"))"
    return
  fi
  if ! grep -q "^PASS $top" "$log"; then
    fail "$top $variant seed $seed gave no pass line (build/tag/$(basename "$log"))"
    return
  fi
  echo "PASS $top $variant seed $seed: $(grep '^decisions\|^grants' "$log" | head -1)"
}

rm -rf "$build"/obj_*
for variant in large small; do
  defines=""
  [ "$variant" = small ] && defines="-DGK_BUILD_SMALL"
  for seed in 1 2; do
    run_test tb_gk_tag_bank "$variant" "$seed" $defines
    run_test tb_gk_capacity "$variant" "$seed" $defines
  done
done

if [ "$failures" -ne 0 ]; then
  echo "FAIL tag bank and capacity: $failures failure(s)"
  exit 1
fi
echo "PASS tag bank and capacity"
