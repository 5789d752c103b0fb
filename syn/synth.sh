#!/usr/bin/env bash
# ============================================================================
# synth.sh : ASAP7 synthesis and slow-corner timing report
# ============================================================================
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
build="${GK_BUILD:-large}"
top="${GK_TOP:-gk_slc}"
if [ "${top}" = gk_slc ]; then
    out="${root}/build/syn/${build}"
    name="${build}"
else
    out="${root}/build/syn/unit/${build}/${top}"
    name="${build} ${top}"
fi
report="${out}/synth_report.txt"

fail() {
    echo "synth ${name}: FAIL: $*"
    exit 1
}

# ----------------------------------------------------------------------------
# Tools
# ----------------------------------------------------------------------------
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
[ -f "${FLOW_HOME}/Makefile" ] || fail "no OpenROAD flow Makefile in FLOW_HOME"
for tool in yosys openroad make awk; do
    command -v "${tool}" > /dev/null || fail "${tool} not found"
done

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# The flow work area is cleared first because the flow tracks only the RTL
# files and not the configuration or the file lists.
rm -rf "${out}"
mkdir -p "${out}"

flow=(make -f "${FLOW_HOME}/Makefile"
      DESIGN_CONFIG="${root}/syn/config.mk"
      GK_BUILD="${build}"
      GK_TOP="${top}"
      WORK_HOME="${out}/work")

echo "synth ${name}: running the flow synthesis step, log in ${out}/flow.log"
"${flow[@]}" synth > "${out}/flow.log" 2>&1 || fail "flow synthesis step, see ${out}/flow.log"

results="$("${flow[@]}" --no-print-directory print-RESULTS_DIR | sed -n "s/^RESULTS_DIR: //p")"
reports="$("${flow[@]}" --no-print-directory print-REPORTS_DIR | sed -n "s/^REPORTS_DIR: //p")"
[ -s "${results}/1_synth.odb" ] || fail "no synthesized database"
[ -s "${reports}/synth_stat.txt" ] || fail "no Yosys cell report"
cp "${reports}/synth_stat.txt" "${out}/synth_stat.txt"

# ----------------------------------------------------------------------------
# Timing and area
# ----------------------------------------------------------------------------
echo "synth ${name}: timing at the slow corner"
"${flow[@]}" run RUN_SCRIPT="${root}/syn/report_synth.tcl" GK_REPORT="${report}" \
    > "${out}/report.log" 2>&1 || fail "timing report, see ${out}/report.log"

[ -s "${report}" ] || fail "no report written"
for title in "cells" \
             "area (um^2)" \
             "rst_n paths before buffering, WC corner" \
             "worst setup slack, WC corner (ps)" \
             "ten worst setup paths, WC corner" \
             "worst setup path in full, WC corner" \
             "setup slack by path group, WC corner (ps)" \
             "worst setup slack after sizing, WC corner (ps)" \
             "setup slack by path group after sizing, WC corner (ps)" \
             "ten worst setup paths after sizing, WC corner" \
             "worst setup path after sizing in full, WC corner" \
             "end"; do
    grep -qxF "== ${title}" "${report}" || fail "report section missing: ${title}"
done
grep -Eq "^worst slack max -?[0-9]" "${report}" || fail "no worst slack in the report"
grep -q "Startpoint" "${report}" || fail "no timing path in the report"

cat "${report}"
echo "synth ${name}: report in ${report}"
