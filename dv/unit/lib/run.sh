#!/usr/bin/env bash
# ============================================================================
# run.sh : lint and run the common library unit tests
# ============================================================================
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/lib"
mkdir -p "$build"
cd "$root" || exit 1

failures=0
fail() {
  echo "FAIL $*"
  failures=$((failures + 1))
  if [ "${GK_FIRST_FAIL:-0}" = 1 ]; then exit 1; fi
}

for tool in verilator slang yosys; do
  command -v "$tool" > /dev/null || { echo "FAIL $tool not found"; exit 1; }
done

# ============================================================================
# Lint
# ============================================================================
modules="gk_prio_enc gk_rr_arb gk_wrr_arb gk_secded_enc gk_secded_dec gk_ram_1rw gk_ram_1r1w gk_fifo"
for module in $modules; do
  if ! verilator --lint-only -Wall -f rtl/lib/lib.f --top-module "$module" \
      > "$build/lint_$module.log" 2>&1; then
    fail "verilator lint $module (build/lib/lint_$module.log)"
  fi
  if ! slang -q -f rtl/lib/lib.f --top "$module" > "$build/slang_$module.log" 2>&1; then
    fail "slang $module (build/lib/slang_$module.log)"
  fi
done

# Macro tiling as synthesis sees it, against the macro models' ports
for params in "gk_ram_1rw 1184 2048 11" "gk_ram_1rw 100 300 9" "gk_ram_1r1w 512 48 6" \
    "gk_ram_1r1w 100 300 9"; do
  set -- $params
  if ! slang -q -DSYNTHESIS -f rtl/lib/lib.f -f dv/unit/lib/asap7/asap7_models.f --top "$1" \
      -G WIDTH="$2" -G DEPTH="$3" -G ADDR_W="$4" > "$build/slang_macro_$1_$2x$3.log" 2>&1; then
    fail "slang SYNTHESIS $1 $2x$3 (build/lib/slang_macro_$1_$2x$3.log)"
  fi
done

# Yosys elaboration of the macro path, with the macros as black boxes
mkdir -p "$build/blackbox"
for model in dv/unit/lib/asap7/fake*.sv; do
  { echo "(* blackbox *)"; sed -n '/^module/,/^);/p' "$model"; echo "endmodule"; } \
    > "$build/blackbox/$(basename "$model")"
done
for params in "gk_ram_1rw 1184 2048 11 31 fakeram7_2048x39" "gk_ram_1rw 100 300 9 6 fakeram7_128x64" \
    "gk_ram_1r1w 512 46 6 8 fakeregfile_64x64"; do
  set -- $params
  log="$build/yosys_$1_$2x$3.log"
  if ! yosys -p "read_slang -DSYNTHESIS -Irtl/include $build/blackbox/*.sv -f rtl/lib/lib.f \
      --top $1 -G WIDTH=$2 -G DEPTH=$3 -G ADDR_W=$4; hierarchy -top $1; proc; flatten; \
      opt -fast; check -assert; stat" > "$log" 2>&1; then
    fail "yosys $1 $2x$3 (build/lib/$(basename "$log"))"
  elif ! grep -Eq "^ +$5 +$6\$" "$log"; then
    fail "yosys $1 $2x$3 did not use $5 $6 (build/lib/$(basename "$log"))"
  fi
done

# ============================================================================
# Simulation, register arrays and ASAP7 macro tiles
# ============================================================================
run_variant() {
  local variant=$1
  shift
  rm -rf "$build/obj_$variant"
  if ! verilator --binary --timing --assert -j 2 --build-jobs 2 \
      -Mdir "$build/obj_$variant" --top-module tb_gk_lib -o tb_gk_lib "$@" \
      -f rtl/lib/lib.f -f rtl/checkers/gk_lib_chk.f -y dv/unit/lib +libext+.v+.sv \
      dv/unit/lib/tb_gk_lib.sv > "$build/build_$variant.log" 2>&1; then
    fail "build $variant (build/lib/build_$variant.log)"
    return
  fi
  if ! "$build/obj_$variant/tb_gk_lib" +verilator+seed+1 > "$build/run_$variant.log" 2>&1; then
    fail "run $variant (build/lib/run_$variant.log)"
    return
  fi
  if ! grep -q "^PASS tb_gk_lib" "$build/run_$variant.log"; then
    fail "run $variant gave no pass line (build/lib/run_$variant.log)"
    return
  fi
  echo "PASS $variant: $(grep '^PASS' "$build/run_$variant.log")"
}

run_variant flop
run_variant macro +define+GK_RAM_MACROS -f dv/unit/lib/asap7/asap7_models.f

if [ "$failures" -ne 0 ]; then
  echo "FAIL common library: $failures failure(s)"
  exit 1
fi
echo "PASS common library"
