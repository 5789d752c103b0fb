#!/usr/bin/env bash
# ============================================================================
# pnr.sh : ASAP7 layout of the small build with 256 sets
# ============================================================================
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
stage="${1:-finish}"
top="${GK_TOP:-gk_slc}"
params="$(echo "${GK_PARAMS:-}" | tr '=,' '  ')"
out="${root}/build/syn/small_pnr/${GK_RUN:-${top}}"
report="${out}/pnr_report.txt"

fail() {
    echo "pnr: FAIL: $*"
    exit 1
}

case "${stage}" in
    synth)     stage_db="1_synth.odb";     stage_sdc="1_synth.sdc" ;;
    floorplan) stage_db="2_floorplan.odb"; stage_sdc="2_floorplan.sdc" ;;
    place)     stage_db="3_place.odb";     stage_sdc="3_place.sdc" ;;
    cts)       stage_db="4_cts.odb";       stage_sdc="4_cts.sdc" ;;
    grt)       stage_db="5_1_grt.odb";     stage_sdc="5_1_grt.sdc" ;;
    route)     stage_db="5_route.odb";     stage_sdc="5_route.sdc" ;;
    finish)    stage_db="6_final.odb";     stage_sdc="6_final.sdc" ;;
    *)         fail "unknown stage ${stage}, expected synth, floorplan, place, cts, grt, route or finish" ;;
esac

# ----------------------------------------------------------------------------
# Tools
# ----------------------------------------------------------------------------
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
[ -f "${FLOW_HOME}/Makefile" ] || fail "no OpenROAD flow Makefile in FLOW_HOME"
for tool in yosys openroad make awk; do
    command -v "${tool}" > /dev/null || fail "${tool} not found"
done

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
# The work area is kept, so a run stopped at one stage resumes from there.
# Remove the work area after a change to the configuration. GK_TOP names
# one unit to lay out alone, with the small build parameters, GK_PARAMS
# its parameter overrides (SOURCES=3,SRC_W=2) and GK_UTIL its core
# utilization in percent where it differs from the configuration's.
# GK_RUN names the run's folder where one unit is laid out with several
# parameter values (gk_tag_front_BANK1).
# PNR_CORES or NUM_CORES limits the flow's threads.
mkdir -p "${out}"
flow=(make -f "${FLOW_HOME}/Makefile"
      DESIGN_CONFIG="${root}/syn/config.mk"
      GK_BUILD=small
      GK_PNR_SETS=1
      GK_TOP="${top}"
      GK_PARAMS="${params}"
      WORK_HOME="${out}/work")
if [ -n "${GK_UTIL:-}" ]; then
    flow+=(CORE_UTILIZATION="${GK_UTIL}")
fi

# NUM_CORES comes from make pnr, PNR_CORES from a direct run
cores="${NUM_CORES:-${PNR_CORES:-}}"
if [ -n "${cores}" ]; then
    [[ "${cores}" =~ ^[1-9][0-9]*$ ]] || fail "core count ${cores} is not a positive number"
    flow+=(NUM_CORES="${cores}")
fi

# Ports that meet a register elsewhere in the block take the registered
# delay of the SDC, from the list that syn/pnr_check.sh writes.
if [ "${top}" != "gk_slc" ]; then
    budget="${root}/build/syn/pnr_check/budgets/${GK_RUN:-${top}}.tcl"
    [ -s "${budget}" ] || fail "no port budget ${budget}, run syn/pnr_check.sh first"
    export GK_PORT_BUDGET="${budget}"
fi

echo "pnr: running the flow to ${stage}, log in ${out}/flow.log"
"${flow[@]}" "${stage}" >> "${out}/flow.log" 2>&1 || fail "flow stopped before ${stage}, see ${out}/flow.log"

results="$("${flow[@]}" --no-print-directory print-RESULTS_DIR | sed -n "s/^RESULTS_DIR: //p")"
[ -s "${results}/${stage_db}" ] || fail "no database for ${stage}"

# ----------------------------------------------------------------------------
# Cells, slack and routing
# ----------------------------------------------------------------------------
"${flow[@]}" run RUN_SCRIPT="${root}/syn/report_pnr.tcl" GK_REPORT="${report}" \
    GK_STAGE="${stage}" GK_STAGE_DB="${stage_db}" GK_STAGE_SDC="${stage_sdc}" \
    > "${out}/report.log" 2>&1 || fail "timing report, see ${out}/report.log"

[ -s "${report}" ] || fail "no report written"
titles=("stage" "cells" "setup, WC corner" "hold, WC corner" "setup, BC corner"
        "hold, BC corner" "slack (ps)" "end")
if [ "${stage}" = "route" ] || [ "${stage}" = "finish" ]; then
    titles+=("routing")
fi
for title in "${titles[@]}"; do
    grep -qxF "== ${title}" "${report}" || fail "report section missing: ${title}"
done

cat "${report}"

# ----------------------------------------------------------------------------
# Sign-off checks
# ----------------------------------------------------------------------------
# A finished layout passes with every net routed, no router violation and
# no negative setup or hold slack at either corner.
if [ "${stage}" = "finish" ]; then
    awk '/^== slack/ { table = 1; next } /^== / { table = 0 }
         table && NF == 4 && $1 != "corner" { rows++; if ($3 + 0 < 0 || $4 + 0 < 0) bad = 1 }
         table && NF != 0 && NF != 4 { bad = 1 }
         END { exit bad || rows != 4 }' "${report}" || fail "negative slack or unparsed slack table"
    unrouted="$(awk '/^unrouted nets/ { print $3 }' "${report}")"
    violations="$(awk '/^router DRC violations/ { print $4 }' "${report}")"
    [ "${unrouted}" = "0" ] || fail "${unrouted:-unknown} unrouted nets"
    [ "${violations}" = "0" ] || fail "${violations:-unknown} router DRC violations"
fi
echo "pnr: ${stage} done, report in ${report}"
