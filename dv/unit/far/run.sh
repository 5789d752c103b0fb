#!/usr/bin/env bash
# ============================================================================
# run.sh : lint and run the far scheduler unit test in every build
# ============================================================================
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/far"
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
  rtl/lib/gk_ram_1r1w_tiles.v rtl/lib/gk_fifo.v rtl/lib/gk_reg_slice.v rtl/sched/gk_far_regulator.v
  rtl/sched/gk_far_sched.v"

for variant in large small; do
  defines=()
  [ "$variant" = small ] && defines=(-DGK_BUILD_SMALL)

  # Lint
  # shellcheck disable=SC2086
  if ! verilator --lint-only -Wall "${defines[@]}" -Irtl/include rtl/lint/waivers.vlt $rtl_files \
      --top-module gk_far_sched > "$build/lint_$variant.log" 2>&1; then
    fail "verilator lint $variant (build/far/lint_$variant.log)"
  fi
  # shellcheck disable=SC2086
  if ! slang -q "${defines[@]}" -Irtl/include $rtl_files --top gk_far_sched \
      > "$build/slang_$variant.log" 2>&1; then
    fail "slang $variant (build/far/slang_$variant.log)"
  fi

  # Simulation
  rm -rf "$build/obj_$variant"
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style "${defines[@]}" \
      -Irtl/include -j 2 --build-jobs 2 -Mdir "$build/obj_$variant" --top-module tb_gk_far_sched \
      -o tb_gk_far_sched $rtl_files rtl/checkers/gk_lib_fifo_chk.sv rtl/checkers/gk_lib_rr_arb_chk.sv \
      rtl/checkers/gk_lib_reg_slice_chk.sv \
      dv/unit/far/tb_gk_far_sched.sv > "$build/build_$variant.log" 2>&1; then
    fail "build $variant (build/far/build_$variant.log)"
    continue
  fi
  for seed in 1 5; do
    log="$build/run_${variant}_$seed.log"
    if ! timeout 600 "$build/obj_$variant/tb_gk_far_sched" +seed=$seed > "$log" 2>&1; then
      fail "run $variant seed $seed (build/far/run_${variant}_$seed.log)"
      continue
    fi
    if ! grep -q "^PASS tb_gk_far_sched" "$log"; then
      fail "run $variant seed $seed gave no pass line (build/far/run_${variant}_$seed.log)"
      continue
    fi
    echo "PASS $variant seed $seed: $(grep '^PASS' "$log")"
  done
done

if [ "$failures" -ne 0 ]; then
  echo "FAIL far scheduler: $failures failure(s)"
  exit 1
fi
echo "PASS far scheduler"
