#!/usr/bin/env bash
# ============================================================================
# run.sh : gate-level reset and top-level checks of unit netlists
# ============================================================================
# Usage: dv/gates/run.sh [unit ...]
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1

build=build/gates
units_file=dv/gates/units.txt
tests=${GK_GATES_TESTS:-worked_sequences random_traffic}
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
macro_models=dv/unit/lib/asap7/asap7_models.f
timeout_sim=${GK_GATES_TIMEOUT:-1800}
timeout_build=${GK_GATES_BUILD_TIMEOUT:-5400}
build_jobs=${GK_GATES_JOBS:-2}

failures=0
fail() {
  echo "FAIL $*"
  failures=$((failures + 1))
}

# ============================================================================
# Tools and models
# ============================================================================
[ -n "${FLOW_HOME:-}" ] || { echo "FAIL gates: FLOW_HOME is not set"; exit 1; }
[ -f "$FLOW_HOME/Makefile" ] || { echo "FAIL gates: no OpenROAD flow Makefile in FLOW_HOME"; exit 1; }
for tool in yosys openroad make awk flock iverilog vvp verilator timeout; do
  command -v "$tool" > /dev/null || { echo "FAIL gates: $tool not found"; exit 1; }
done

cell_models=()
for group in AO INVBUF OA SEQ SIMPLE; do
  model=$(ls "$cells"/asap7sc7p5t_${group}_RVT_TT_*.v 2> /dev/null | head -1)
  [ -n "$model" ] || { echo "FAIL gates: no ASAP7 $group cell model in $cells"; exit 1; }
  cell_models+=("$model")
done
[ -f "$macro_models" ] || { echo "FAIL gates: $macro_models not found"; exit 1; }

# ============================================================================
# Unit list
# ============================================================================
# A line that starts with white space continues the control outputs of the
# unit above it.
declare -a unit_names
declare -A unit_params unit_checks unit_controls
while IFS= read -r line; do
  case "$line" in '' | '#'*) continue ;; esac
  if [[ "$line" =~ ^[[:space:]] ]]; then
    [ ${#unit_names[@]} -gt 0 ] || { echo "FAIL gates: $units_file starts with a continuation"; exit 1; }
    unit_controls[${unit_names[-1]}]+=" $line"
  else
    read -r name params checks controls <<< "$line"
    case "$checks" in
      reset | reset,top) ;;
      *) echo "FAIL gates: $units_file: checks of $name are not reset or reset,top"; exit 1 ;;
    esac
    unit_names+=("$name")
    unit_params[$name]=$params
    unit_checks[$name]=$checks
    unit_controls[$name]=$controls
  fi
done < "$units_file"

# Every unit that make pnr lays out gets both checks, with the parameters
# that it is laid out with, and a unit that is not laid out gets the reset
# check only.
declare -A pnr_params
while read -r name params _; do
  case "$name" in '' | '#'*) continue ;; esac
  pnr_params[$name]=$params
done < syn/pnr_units.txt
[ ${#pnr_params[@]} -gt 0 ] || { echo "FAIL gates: no units in syn/pnr_units.txt"; exit 1; }
for name in "${!pnr_params[@]}"; do
  [ "${unit_checks[$name]:-}" = reset,top ] && [ "${unit_params[$name]}" = "${pnr_params[$name]}" ] ||
    { echo "FAIL gates: laid-out unit $name has no reset,top line with its parameters in $units_file"; exit 1; }
done
for name in "${unit_names[@]}"; do
  [ "${unit_checks[$name]}" = reset ] || [ -n "${pnr_params[$name]:-}" ] ||
    { echo "FAIL gates: $name is not laid out, so its checks in $units_file must be reset"; exit 1; }
done

selected=("${unit_names[@]}")
if [ $# -gt 0 ]; then
  selected=("$@")
fi

# ============================================================================
# Synthesis of one unit through the flow
# ============================================================================
# Small build with 256 sets, as make pnr lays the units out. The work area is
# cleared first because the flow tracks only the RTL files. Syntheses take a
# lock, so that two runs on one machine synthesize one unit at a time and
# overlap only in simulation. A netlist made for one value of a per-instance
# parameter has its modules renamed after that value, so that the netlists
# of every value can be built together.
synthesize() {
  local unit=$1 module=$2 out=$3 params=$4
  local flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
    GK_BUILD=small GK_PNR_SETS=1 GK_TOP="$unit" WORK_HOME="$root/$out/work/$module")
  [ "$params" = - ] || flow+=(VERILOG_TOP_PARAMS="${params//[=,]/ }")

  rm -rf "$out/work/$module" "$out/$module.v"
  mkdir -p "$out/work"
  if ! flock "$build/synth.lock" "${flow[@]}" synth > "$out/synth_$module.log" 2>&1; then
    fail "$module synthesis ($out/synth_$module.log)"
    return 1
  fi
  local results
  results=$("${flow[@]}" --no-print-directory print-RESULTS_DIR | sed -n "s/^RESULTS_DIR: //p")
  if [ ! -s "$results/1_2_yosys.v" ]; then
    fail "$module synthesis wrote no netlist"
    return 1
  fi
  sed -e "s/^module $unit(/module $module(/" -e "s/\\\$$unit\\./\$$module./g" \
    "$results/1_2_yosys.v" > "$out/$module.v"
  echo "PASS $module synthesis ($params): $(grep -c '_ASAP7_75t_R ' "$out/$module.v") cells," \
    "$(grep -Ec '^ *fake(ram7|regfile)_' "$out/$module.v") macros"
}

# ============================================================================
# Reset from X in Icarus
# ============================================================================
# The unit's ports, instance, input drive and checks are written from the
# port declarations of the netlist into an include file of the testbench.
# An output listed as field@valid is checked only while valid is 1.
reset_check() {
  local unit=$1 netlist=$2 out=$3 controls=$4
  mkdir -p "$out"
  if ! awk -v unit="$unit" -v controls="$controls" '
      BEGIN { count = split(controls, control, " ") }
      $0 ~ "^module " unit "[(]" { inside = 1; next }
      inside && /^endmodule/ { exit }
      inside && ($1 == "input" || $1 == "output") {
        range = ""; name = $2
        if ($2 ~ /^\[/) { range = $2; name = $3 }
        sub(/;$/, "", name)
        width = 1
        low = 0
        if (range != "") { split(substr(range, 2), limit, ":"); width = limit[1] - limit[2] + 1; low = limit[2] + 0 }
        ports[++ports_count] = name; direction[name] = $1; widths[name] = width; ranges[name] = range
        lows[name] = low
      }
      END {
        printf "  localparam UNIT_NAME = \"%s\";\n\n", unit
        for (i = 1; i <= ports_count; i++) {
          name = ports[i]
          if (name == "clk" || name == "rst_n") continue
          printf "  %s %s %s;\n", direction[name] == "input" ? "reg " : "wire", ranges[name], name
        }
        printf "\n  %s u_dut (\n", unit
        for (i = 1; i <= ports_count; i++)
          printf "      .%s(%s)%s\n", ports[i], ports[i], i < ports_count ? "," : ""
        printf "  );\n\n  task drive_inputs;\n    input random;\n    begin\n"
        for (i = 1; i <= ports_count; i++) {
          name = ports[i]
          if (direction[name] != "input" || name == "clk" || name == "rst_n") continue
          printf "      %s = random ? {%d{$random(seed)}} : %d\x27d0;\n", name, int((widths[name] + 31) / 32), widths[name]
        }
        printf "    end\n  endtask\n\n  task check_outputs;\n    begin\n"
        status = 0
        for (i = 1; i <= count; i++) {
          name = control[i]; qualifier = ""
          if (split(control[i], pair, "@") == 2) { name = pair[1]; qualifier = pair[2] }
          if (direction[name] != "output" || (qualifier != "" && direction[qualifier] != "output")) {
            print "no output " control[i] " in the netlist of " unit > "/dev/stderr"
            status = 1
            continue
          }
          if (qualifier == "") {
            printf "      if (^%s === 1\x27bx) report_unknown(\"%s\");\n", name, name
          } else if (widths[qualifier] == 1) {
            printf "      if (%s === 1\x27b1 && ^%s === 1\x27bx) report_unknown(\"%s\");\n", \
              qualifier, name, control[i]
          } else if (widths[name] % widths[qualifier] != 0) {
            print control[i] " has no whole field per valid bit in " unit > "/dev/stderr"
            status = 1
          } else {
            # One field lane per bit of a vector of valids
            lane = widths[name] / widths[qualifier]
            for (j = 0; j < widths[qualifier]; j++)
              printf "      if (%s[%d] === 1\x27b1 && ^%s[%d:%d] === 1\x27bx) report_unknown(\"%s[%d]\");\n", \
                qualifier, lows[qualifier] + j, name, lows[name] + (j + 1) * lane - 1, lows[name] + j * lane, \
                control[i], j
          }
        }
        printf "    end\n  endtask\n"
        if (ports_count == 0 || count == 0) status = 1
        exit status
      }' "$netlist" > "$out/gk_gates_dut.vh" 2> "$out/ports.log"; then
    fail "$unit reset bench: $(head -1 "$out/ports.log")"
    return 1
  fi

  if ! iverilog -g2012 -o "$out/reset.vvp" -I "$out" dv/gates/gk_gates_reset_tb.v "$netlist" \
      "${cell_models[@]}" -c "$macro_models" > "$out/reset_build.log" 2>&1; then
    fail "$unit reset bench build ($out/reset_build.log)"
    return 1
  fi

  local mode status=0
  for mode in zero random; do
    timeout "$timeout_sim" vvp -n "$out/reset.vvp" +seed=1 "+$mode" > "$out/reset_$mode.log" 2>&1
    if grep -q "^PASS $unit" "$out/reset_$mode.log"; then
      grep "^PASS $unit" "$out/reset_$mode.log"
    else
      fail "$unit reset from X, $mode inputs: $(grep -m1 -E '^(FAIL|X or Z)' "$out/reset_$mode.log")" \
        "($out/reset_$mode.log)"
      status=1
    fi
  done
  return $status
}

# ============================================================================
# Top-level tests with the unit netlists
# ============================================================================
# Every unit's RTL file and bound checkers are left out, and the netlists,
# the cell models and the macro models take their place in one build. The
# netlist has no parameters, so the overrides on the unit's instance in
# gk_slc are waived. The parameters in the unit list must therefore equal
# those overrides. With one netlist per value of a parameter, a wrapper with
# the unit's own module header picks the netlist of each instance by that
# value.
top_tests() {
  local out=$build/top
  local units=("$@")
  local unit rtl_file module value variant
  local -a rtl_files=() netlists=()

  # The testbench makefile does not track the netlists, so the build
  # starts from an empty directory.
  rm -rf "$out"
  mkdir -p "$out"

  for unit in "${units[@]}"; do
    rtl_file=$(grep -l "^module $unit\b" $(grep -v '^[+-]' rtl/gk_slc_units.f))
    [ -n "$rtl_file" ] || { fail "$unit has no RTL file in rtl/gk_slc_units.f"; return 1; }
    rtl_files+=("$rtl_file")

    variant=${unit_variant[$unit]}
    for module in ${unit_modules[$unit]}; do
      netlists+=("$build/$unit/$module.v")
    done
    [ -n "$variant" ] || continue
    {
      echo '`include "gk_defs.vh"'
      sed -n "/^module $unit\b/,/^);/p" "$rtl_file"
      echo "  generate"
      echo "    case (${variant%%=*})"
      for module in ${unit_modules[$unit]}; do
        value=${module##*_${variant%%=*}}
        echo "      $value: begin : g_$value"
        echo "        $module u_gates (.*);"
        echo "      end"
      done
      echo "      default: begin : g_none"
      echo "        initial \$fatal(1, \"$unit: no netlist for this ${variant%%=*}\");"
      echo "      end"
      echo "    endcase"
      echo "  endgenerate"
      echo "endmodule"
    } > "$out/${unit}_wrapper.sv"
    netlists+=("$out/${unit}_wrapper.sv")
  done

  {
    echo "-Wno-PINNOTFOUND"
    echo "+define+GK_PNR_SETS"
    echo "+define+GK_GATES"
    grep -vxF "$(printf "%s\n" "${rtl_files[@]}")" rtl/gk_slc_units.f
    grep -L -E "^bind ($(IFS='|'; echo "${units[*]}")) " rtl/checkers/*.sv
    printf "%s\n" "${netlists[@]}"
    printf "%s\n" "${cell_models[@]}"
    cat "$macro_models"
  } > "$out/design.f"

  local start
  start=$(date +%s)
  if ! timeout "$timeout_build" make -f dv/dv.mk DV_BUILD="$out/dv" DV_COVERAGE=0 DV_COVER_SRCS= \
      DV_JOBS="$build_jobs" DV_RTL_SMALL="-f $out/design.f" "$out/dv/small/Vgk_tb_top" \
      > "$out/dv_build.log" 2>&1; then
    fail "top-level build with ${units[*]} ($out/dv_build.log, $out/dv/small.log)"
    return 1
  fi
  echo "PASS top-level build with ${units[*]} in $(($(date +%s) - start)) s"

  local test entry seed plusargs log code
  for test in $tests; do
    entry=$(awk -v test="$test" '$1 == test && $2 == "small" { print; exit }' dv/tests/list.txt)
    if [ -z "$entry" ]; then
      fail "top-level test $test: no small entry in dv/tests/list.txt"
      continue
    fi
    read -r _ _ seed plusargs <<< "$entry"
    log="$out/${test}_$seed.log"
    timeout "$timeout_sim" "$out/dv/small/Vgk_tb_top" +GK_TEST="$test" +GK_SEED="$seed" \
      +verilator+seed+"$seed" $plusargs > "$log" 2>&1
    code=$?
    if [ $code -eq 0 ] && grep -q "^GK_RESULT PASS" "$log"; then
      echo "PASS top-level $test small seed $seed"
    else
      fail "top-level $test small seed $seed, exit $code:" \
        "$(grep -m1 -E '^GK_RESULT|ERROR|%Error' "$log" | cut -c1-120) ($log)"
    fi
  done
}

# ============================================================================
# Units
# ============================================================================
# A parameter given as VALUE/VALUE/... gets one netlist per value. The reset
# check of a unit runs while the next unit is synthesized. The loop sits in a
# function, so that bash has read all of it before it starts.
declare -A unit_modules unit_variant

wait_reset() {
  [ -n "${reset_pid:-}" ] || return 0
  wait "$reset_pid" || failures=$((failures + 1))
  reset_pid=
}

main() {
  local unit out start params variant value module complete=()
  local -a values modules
  local run_start
  run_start=$(date +%s)
  reset_pid=

  for unit in "${selected[@]}"; do
    if [ -z "${unit_params[$unit]:-}" ]; then
      fail "$unit is not in $units_file"
      continue
    fi
    out=$build/$unit
    mkdir -p "$out"
    start=$(date +%s)
    params=${unit_params[$unit]}
    variant=$(tr ',' '\n' <<< "$params" | grep '/' || true)

    values=(-)
    [ -z "$variant" ] || read -ra values <<< "$(tr '/' ' ' <<< "${variant#*=}")"

    modules=()
    for value in "${values[@]}"; do
      if [ -z "$variant" ]; then
        synthesize "$unit" "$unit" "$out" "$params" && modules+=("$unit")
      else
        module=${unit}_${variant%%=*}$value
        synthesize "$unit" "$module" "$out" "${params/"$variant"/${variant%%=*}=$value}" &&
          modules+=("$module")
      fi
    done
    echo "$unit synthesized in $(($(date +%s) - start)) s"

    wait_reset
    (
      status=0
      for module in "${modules[@]}"; do
        reset_check "$module" "$out/$module.v" "$out/reset_$module" "${unit_controls[$unit]}" || status=1
      done
      exit $status
    ) &
    reset_pid=$!

    # The top-level build needs the netlist of every value
    unit_modules[$unit]="${modules[*]}"
    unit_variant[$unit]=$variant
    if [ "${unit_checks[$unit]}" = reset,top ] && [ ${#modules[@]} -eq ${#values[@]} ]; then
      complete+=("$unit")
    fi
  done
  wait_reset

  if [ ${#complete[@]} -gt 0 ]; then
    top_tests "${complete[@]}"
  fi

  echo "gates run took $(($(date +%s) - run_start)) s"
  if [ "$failures" -ne 0 ]; then
    echo "FAIL gates: $failures failure(s)"
    return 1
  fi
  echo "PASS gates: ${selected[*]}"
}

main; exit $?
