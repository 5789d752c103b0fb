#!/usr/bin/env bash
# ============================================================================
# run.sh : gate-level reset and top-level checks of unit netlists
# ============================================================================
# Usage: dv/gates/run.sh [unit ...]
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1

build=build/gates
tests="worked_sequences random_traffic"
macro_models=dv/unit/lib/asap7/asap7_models.f
jobs=${JOBS:-2}

failures=0
fail() {
  echo "FAIL $*"
  failures=$((failures + 1))
}

# ----------------------------------------------------------------------------
# Tools, cell models and units
# ----------------------------------------------------------------------------
[ -f "${FLOW_HOME:-}/Makefile" ] || { echo "FAIL gates: no OpenROAD flow in FLOW_HOME"; exit 1; }
for tool in yosys openroad make awk iverilog vvp verilator timeout /usr/bin/time; do
  command -v "$tool" > /dev/null || { echo "FAIL gates: $tool not found"; exit 1; }
done
cell_models=()
cell_libs=()
for group in AO INVBUF OA SEQ SIMPLE; do
  model=$(compgen -G "$FLOW_HOME/platforms/asap7/verilog/stdcell/asap7sc7p5t_${group}_RVT_TT_*.v" | head -1)
  [ -n "$model" ] || { echo "FAIL gates: no ASAP7 $group cell model"; exit 1; }
  cell_models+=("$model")
  lib=$(compgen -G "$FLOW_HOME/platforms/asap7/lib/NLDM/asap7sc7p5t_${group}_RVT_TT_nldm_*.lib*" | head -1)
  [ -n "$lib" ] || { echo "FAIL gates: no ASAP7 $group liberty file"; exit 1; }
  cell_libs+=("$lib")
done
macro_libs=()
for macro in $(sed -n 's|.*/\(fake[a-z0-9_]*\)\.sv$|\1|p' "$macro_models"); do
  [ -f "$FLOW_HOME/platforms/asap7/lib/NLDM/$macro.lib" ] || { echo "FAIL gates: no liberty file of $macro"; exit 1; }
  macro_libs+=("$FLOW_HOME/platforms/asap7/lib/NLDM/$macro.lib")
done

# A line that starts with white space continues the outputs of the unit above
declare -A params controls
order=()
while IFS= read -r line; do
  case "$line" in '' | '#'*) continue ;; esac
  if [[ "$line" =~ ^[[:space:]] ]]; then
    controls[${order[-1]}]+=" $line"
  else
    read -r name value rest <<< "$line"
    order+=("$name")
    params[$name]=$value
    controls[$name]=$rest
  fi
done < dv/gates/units.txt

# Every module that gk_slc instantiates must be listed
for name in $(sed -n 's/^ *\(gk_[a-z0-9_]*\) #($/\1/p' rtl/top/gk_slc.v | sort -u); do
  [ -n "${params[$name]:-}" ] || { echo "FAIL gates: $name is instantiated by gk_slc but not listed in dv/gates/units.txt"; exit 1; }
done

selected=("${order[@]}")
[ $# -eq 0 ] || selected=("$@")

# ----------------------------------------------------------------------------
# Synthesis through the flow, small build at 256 sets
# ----------------------------------------------------------------------------
# The work area is cleared first, because the flow tracks only the RTL
# files. A netlist of one value of a listed parameter (BANK=0/1/2/3) has
# its module renamed after that value.
synthesize() {
  local unit=$1 module=$2 values=$3 out=$build/$1 results
  local flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" GK_BUILD=small
    GK_PNR_SETS=1 GK_TOP="$unit" WORK_HOME="$root/$out/work/$module" NUM_CORES=1)
  [ "$values" = - ] || flow+=(VERILOG_TOP_PARAMS="${values//[=,]/ }")
  rm -rf "$out/work/$module"
  mkdir -p "$out"
  if ! "${flow[@]}" synth > "$out/synth_$module.log" 2>&1; then
    fail "$module synthesis ($out/synth_$module.log)"
    return 1
  fi
  results=$("${flow[@]}" --no-print-directory print-RESULTS_DIR | sed -n "s/^RESULTS_DIR: //p")
  [ -s "$results/1_2_yosys.v" ] || { fail "$module synthesis wrote no netlist"; return 1; }
  sed -e "s/^module $unit(/module $module(/" -e "s/\\\$$unit\\./\$$module./g" \
    "$results/1_2_yosys.v" > "$out/$module.v"
  echo "PASS $module synthesis ($values): $(grep -c '_ASAP7_75t_R ' "$out/$module.v") cells," \
    "$(grep -Ec '^ *fake(ram7|regfile)_' "$out/$module.v") macros"
}

# ----------------------------------------------------------------------------
# Reset from X in Icarus
# ----------------------------------------------------------------------------
# The ports, instance, input drive and output checks of the testbench are
# written from the netlist's port declarations. An output listed as
# field@valid is checked only while its valid bit (or lane) is 1, and an
# input listed as name=0 is held at zero under random inputs too.
reset_check() {
  local unit=$1 out=$build/$2/reset_$1 mode
  mkdir -p "$out"
  if ! awk -v unit="$unit" -v list="$3" -f - "$build/$2/$unit.v" > "$out/gk_gates_dut.vh" \
    2> "$out/ports.log" << 'EOT'; then
$0 ~ "^module " unit "[(]" { inside = 1; next }
inside && /^endmodule/ { exit }
inside && ($1 == "input" || $1 == "output") {
  name = ($2 ~ /^\[/) ? $3 : $2; sub(/;$/, "", name)
  range[name] = ($2 ~ /^\[/) ? $2 : ""; width[name] = 1; low[name] = 0
  if (range[name] != "") { split(substr(range[name], 2), edge, ":"); width[name] = edge[1] - edge[2] + 1; low[name] = edge[2] }
  port[++ports] = name; dir[name] = $1
}
END {
  printf "  localparam UNIT_NAME = \"%s\";\n", unit
  for (i = 1; i <= ports; i++) if (port[i] != "clk" && port[i] != "rst_n")
    printf "  %s %s %s;\n", dir[port[i]] == "input" ? "reg" : "wire", range[port[i]], port[i]
  printf "  %s u_dut (\n", unit
  for (i = 1; i <= ports; i++) printf "      .%s(%s)%s\n", port[i], port[i], i < ports ? "," : ""
  count = split(list, control, " ")
  for (i = 1; i <= count; i++) if (split(control[i], pair, "=") == 2) {
    if (dir[pair[1]] != "input" || pair[2] != "0") { print "no input " control[i] > "/dev/stderr"; bad = 1 }
    held[pair[1]] = 1
  }
  printf "  );\n  task drive_inputs;\n    input random;\n    begin\n"
  for (i = 1; i <= ports; i++) if (dir[port[i]] == "input" && port[i] != "clk" && port[i] != "rst_n") {
    if (held[port[i]]) { printf "      %s = %d'd0;\n", port[i], width[port[i]]; continue }
    printf "      %s = random ? {%d{$random(seed)}} : %d'd0;\n", port[i], int((width[port[i]] + 31) / 32), width[port[i]]
  }
  printf "    end\n  endtask\n  task check_outputs;\n    begin\n"
  for (i = 1; i <= count; i++) {
    if (control[i] ~ /=/) continue
    valid = ""; name = control[i]
    if (split(control[i], pair, "@") == 2) { name = pair[1]; valid = pair[2] }
    if (dir[name] != "output" || (valid != "" && dir[valid] != "output")) { print "no output " control[i] > "/dev/stderr"; bad = 1; continue }
    if (valid == "") { printf "      if (^%s === 1'bx) report_unknown(\"%s\");\n", name, name; continue }
    if (width[name] % width[valid] != 0) { print control[i] " has no whole field per valid bit" > "/dev/stderr"; bad = 1; continue }
    if (range[valid] == "") { printf "      if (%s === 1'b1 && ^%s === 1'bx) report_unknown(\"%s\");\n", valid, name, control[i]; continue }
    lane = width[name] / width[valid]
    for (j = 0; j < width[valid]; j++)
      printf "      if (%s[%d] === 1'b1 && ^%s[%d:%d] === 1'bx) report_unknown(\"%s[%d]\");\n", valid, low[valid] + j, name, low[name] + (j + 1) * lane - 1, low[name] + j * lane, control[i], j
  }
  printf "    end\n  endtask\n"
  exit bad || ports == 0 || count == 0
}
EOT
    fail "$unit reset bench: $(head -1 "$out/ports.log")"
    return
  fi
  if ! iverilog -g2012 -o "$out/reset.vvp" -I "$out" dv/gates/gk_gates_reset_tb.v "$build/$2/$unit.v" \
    "${cell_models[@]}" -c "$macro_models" > "$out/reset_build.log" 2>&1; then
    fail "$unit reset bench build ($out/reset_build.log)"
    return
  fi
  for mode in zero random; do
    timeout 1800 vvp -n "$out/reset.vvp" +seed=1 "+$mode" > "$out/reset_$mode.log" 2>&1
    grep "^PASS $unit" "$out/reset_$mode.log" ||
      fail "$unit reset from X, $mode inputs ($out/reset_$mode.log)"
  done
}

# ----------------------------------------------------------------------------
# Wrapper over the netlists of a value list
# ----------------------------------------------------------------------------
# The wrapper takes the unit's name and ports and picks the netlist of the
# value that its instance in gk_slc passes (BANK=1 selects gk_tag_bank_BANK1).
wrapper() {
  local unit=$1 name=$2 values=$3
  awk -v unit="$unit" -v name="$name" -v values="$values" '
    $0 ~ "^module " unit "_" name { inside = 1; header = 1; sub(unit "_" name "[0-9]*", unit) }
    inside && header { print; if (/\);/) { header = 0; printf "  parameter %s = 0;\n", name }; next }
    inside && ($1 == "input" || $1 == "output") { print }
    inside && /^endmodule/ {
      count = split(values, value, " ")
      printf "  generate\n"
      for (i = 1; i <= count; i++)
        printf "    %sif (%s == %s) begin : g_%s%s\n      %s_%s%s u_netlist (.*);\n    end\n", \
          (i > 1 ? "else " : ""), name, value[i], name, value[i], unit, name, value[i]
      printf "  endgenerate\nendmodule\n"
      exit
    }' "$build/$unit/${unit}_${name}${values%% *}.v"
}

# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------
# Each netlist is synthesized and checked as its own job, JOBS at a time,
# with its messages kept apart and printed in list order. A reset check
# that fails does not keep the netlist out of the top-level tests.
check_netlist() {
  failures=0
  synthesize "$1" "$2" "$3" && reset_check "$2" "$1" "${controls[$1]}"
  return "$failures"
}

start=$(date +%s)
tasks=()
for unit in "${selected[@]}"; do
  [ -n "${params[$unit]:-}" ] || { fail "$unit is not in dv/gates/units.txt"; continue; }
  variant=$(tr ',' '\n' <<< "${params[$unit]}" | grep '/' || true)
  if [ -z "$variant" ]; then
    tasks+=("$unit $unit ${params[$unit]}")
    continue
  fi
  for value in $(tr '/' ' ' <<< "${variant#*=}"); do
    tasks+=("$unit ${unit}_${variant%%=*}$value ${params[$unit]/"$variant"/${variant%%=*}=$value}")
  done
done

for task in "${tasks[@]}"; do
  read -r unit module values <<< "$task"
  mkdir -p "$build/$unit"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 5; done
  check_netlist "$unit" "$module" "$values" > "$build/$unit/$module.out" 2>&1 &
done
wait

# A unit replaces its RTL when every one of its netlists was written
netlists=()
wrappers=()
declare -A missing
for task in "${tasks[@]}"; do
  read -r unit module _ <<< "$task"
  cat "$build/$unit/$module.out"
  failures=$((failures + $(grep -c '^FAIL' "$build/$unit/$module.out")))
  if grep -q "^PASS $module synthesis" "$build/$unit/$module.out"; then
    netlists+=("$build/$unit/$module.v")
  else
    missing[$unit]=1
  fi
done
replaced=()
for unit in "${selected[@]}"; do
  [ -n "${params[$unit]:-}" ] && [ -z "${missing[$unit]:-}" ] || continue
  variant=$(tr ',' '\n' <<< "${params[$unit]}" | grep '/' || true)
  if [ -n "$variant" ]; then
    wrapper "$unit" "${variant%%=*}" "$(tr '/' ' ' <<< "${variant#*=}")" > "$build/$unit/$unit.v" || continue
    wrappers+=("$build/$unit/$unit.v")
  fi
  replaced+=("$unit")
done

echo "units took $(($(date +%s) - start)) s"

# ----------------------------------------------------------------------------
# Netlists on the liberty cell functions
# ----------------------------------------------------------------------------
# The Verilator build over the ASAP7 Verilog cell models was stopped after
# 83 minutes. For the top-level tests each netlist is therefore flattened
# onto the logic functions that the PDK's liberty files give its cells, and
# the Verilog models serve the reset check in Icarus only. A cell without
# a liberty function is left undefined, so its netlist fails here.
cell_functions() {
  local netlist=$1 out=$2 module
  module=$(basename "$netlist" .v)
  yosys -q -l "$out/$module.log" -p "read_liberty -ignore_miss_func ${cell_libs[*]}
    read_liberty -lib ${macro_libs[*]}
    read_verilog $netlist
    hierarchy -check -top $module
    setattr -mod -unset keep_hierarchy *
    flatten
    opt_expr
    opt_merge
    opt_clean -purge
    write_verilog -noattr $out/$module.v" > /dev/null 2>&1 && touch "$out/$module.done"
}

# ----------------------------------------------------------------------------
# Top-level tests with the unit netlists
# ----------------------------------------------------------------------------
# The unit RTL and its bound checkers leave the small-build file list, and
# the flattened netlists, wrappers and macro models take their place. The
# testbench makefile does not track the netlists, so the build starts
# afresh. The tests run only when every selected unit has a netlist.
units=$(printf '%s\n' "${selected[@]}" | paste -sd '|')
if [ ${#replaced[@]} -ne ${#selected[@]} ]; then
  fail "top-level tests not run, no netlist of $(printf '%s\n' "${selected[@]}" "${replaced[@]}" | sort | uniq -u | xargs)"
else
  out=$build/top
  rm -rf "$out"
  mkdir -p "$out/flat"
  phase=$(date +%s)
  for netlist in "${netlists[@]}"; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 2; done
    cell_functions "$netlist" "$out/flat" &
  done
  wait
  flat=()
  for netlist in "${netlists[@]}"; do
    module=$(basename "$netlist" .v)
    [ -f "$out/flat/$module.done" ] || { fail "$module on liberty cell functions ($out/flat/$module.log)"; continue; }
    flat+=("$out/flat/$module.v")
  done
  echo "flattening took $(($(date +%s) - phase)) s"
  {
    printf '%s\n' -Wno-PINNOTFOUND +define+GK_PNR_SETS +define+GK_GATES
    while read -r file; do
      [[ "$file" == [+-]* ]] || ! grep -qE "^module ($units)\b" "$file" && echo "$file"
    done < rtl/gk_slc_units.f
    grep -L -E "^bind ($units) " rtl/checkers/*.sv
    printf '%s\n' "${flat[@]}" "${wrappers[@]}"
    cat "$macro_models"
  } > "$out/design.f"
  phase=$(date +%s)
  if [ ${#flat[@]} -eq ${#netlists[@]} ] &&
    timeout 5400 /usr/bin/time -v -o "$out/dv_build.time" \
      make -f dv/dv.mk DV_BUILD="$out/dv" DV_COVERAGE=0 DV_COVER_SRCS= DV_JOBS="$jobs" \
      DV_RTL_SMALL="-f $out/design.f" "$out/dv/small/Vgk_tb_top" > "$out/dv_build.log" 2>&1; then
    echo "top-level build took $(($(date +%s) - phase)) s, at most" \
      "$(awk '/Maximum resident/ { printf "%.1f", $NF / 1048576 }' "$out/dv_build.time") GiB in one process"
    for test in $tests; do
      seed=""
      read -r _ _ seed plusargs < <(awk -v test="$test" '$1 == test && $2 == "small"' dv/tests/list.txt)
      [ -n "${seed:-}" ] || { fail "top-level $test: no small run in dv/tests/list.txt"; continue; }
      phase=$(date +%s)
      timeout 1800 "$out/dv/small/Vgk_tb_top" +GK_TEST="$test" +GK_SEED="$seed" +verilator+seed+"$seed" \
        $plusargs > "$out/${test}_$seed.log" 2>&1
      if grep -q "^GK_RESULT PASS" "$out/${test}_$seed.log"; then
        echo "PASS top-level $test small seed $seed in $(($(date +%s) - phase)) s with ${units//|/ }"
      else
        fail "top-level $test small seed $seed ($out/${test}_$seed.log)"
      fi
    done
  else
    fail "top-level build with ${units//|/ } ($out/dv_build.log)"
  fi
fi

echo "gates run took $(($(date +%s) - start)) s"
[ "$failures" -eq 0 ] || { echo "FAIL gates: $failures failure(s)"; exit 1; }
echo "PASS gates: ${selected[*]}"
