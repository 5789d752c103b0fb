#!/usr/bin/env bash
# ============================================================================
# run.sh : lint and run the register block test in every build
# ============================================================================
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/lib/regs"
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

for variant in large small pnr; do
  case $variant in
    large) defines=() ;;
    small) defines=(-DGK_BUILD_SMALL) ;;
    pnr) defines=(-DGK_BUILD_SMALL -DGK_PNR_SETS) ;;
  esac

  # Lint
  if ! verilator --lint-only -Wall "${defines[@]}" -f rtl/lib/lib.f -f rtl/regs/regs.f \
      --top-module gk_regs > "$build/lint_$variant.log" 2>&1; then
    fail "verilator lint $variant (build/lib/regs/lint_$variant.log)"
  fi
  if ! slang -q "${defines[@]}" -f rtl/lib/lib.f -f rtl/regs/regs.f --top gk_regs \
      > "$build/slang_$variant.log" 2>&1; then
    fail "slang $variant (build/lib/regs/slang_$variant.log)"
  fi

  # Simulation
  rm -rf "$build/obj_$variant"
  if ! verilator --binary --timing --assert -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC "${defines[@]}" \
      -j 2 --build-jobs 2 -Mdir "$build/obj_$variant" --top-module tb_gk_regs -o tb_gk_regs \
      -f rtl/lib/lib.f -f rtl/regs/regs.f -f rtl/checkers/gk_lib_chk.f rtl/checkers/gk_regs_chk.sv \
      dv/unit/regs/tb_gk_regs.sv > "$build/build_$variant.log" 2>&1; then
    fail "build $variant (build/lib/regs/build_$variant.log)"
    continue
  fi
  if ! "$build/obj_$variant/tb_gk_regs" > "$build/run_$variant.log" 2>&1; then
    fail "run $variant (build/lib/regs/run_$variant.log)"
    continue
  fi
  if ! grep -q "^PASS tb_gk_regs" "$build/run_$variant.log"; then
    fail "run $variant gave no pass line (build/lib/regs/run_$variant.log)"
    continue
  fi
  echo "PASS $variant: $(grep '^PASS' "$build/run_$variant.log")"
done

if [ "$failures" -ne 0 ]; then
  echo "FAIL register block: $failures failure(s)"
  exit 1
fi
echo "PASS register block"
