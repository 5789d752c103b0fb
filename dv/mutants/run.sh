#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each enabled mutant to a copy and run its test
# ============================================================================
# A mutant is killed when its test fails. A row whose test is an eqy script
# passes only when the proof finishes with the mutant equivalent. A mutant
# that does not build, or whose line is gone, is reported and fails the run
# so the table is kept current. Survivors fail the run unless waived with a
# reason. The mutants run through one make, which joins the caller's job
# server when there is one and otherwise runs JOBS at a time.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
units_file=dv/mutants/units.txt
waivers=dv/mutants/waivers.tsv
out=build/mutants
jobs="${JOBS:-$(nproc)}"
mkdir -p "${out}"

for file in "${table}" "${units_file}" "${waivers}"; do
    [ -f "${file}" ] || { echo "mutants: ${file} missing"; exit 1; }
done

mapfile -t enabled < <(grep -v '^#' "${units_file}" | sed '/^$/d')
if [ "${#enabled[@]}" -eq 0 ]; then
    echo "mutants: no unit enabled"
    exit 1
fi

# ----------------------------------------------------------------------------
# Rows of the enabled units, top-level tests first because they run longest
# ----------------------------------------------------------------------------
ids=()
while IFS=$'\t' read -r id unit _ _ _ _ _ test; do
    for unit_on in "${enabled[@]}"; do
        [ "${unit}" = "${unit_on}" ] || continue
        case "${test}" in
            dv/run_tests.sh*) ids+=("0 ${id}") ;;
            *) ids+=("1 ${id}") ;;
        esac
    done
done < <(grep -v '^#' "${table}" | sed '/^$/d')
mapfile -t ids < <(printf '%s\n' "${ids[@]}" | sort -s -k1,1n | cut -d' ' -f2)

# Units whose builds take turns share the lock folder of this tree
export GK_BUILD_LOCKS="${PWD}/build/locks"

mutants_mk="${out}/mutants.mk"
rm -f "${out}"/*.verdict
{
    echo ".PHONY: all ${ids[*]}"
    echo "all: ${ids[*]}"
    for id in "${ids[@]}"; do
        echo "${id}:"
        printf '\t@bash dv/mutants/run_one.sh %s %s > %s/%s.verdict; cat %s/%s.verdict\n' \
            "${out}" "${id}" "${out}" "${id}" "${out}" "${id}"
    done
} > "${mutants_mk}"

parallel=(-j "${jobs}")
[[ "${MAKEFLAGS:-}" == *jobserver* ]] && parallel=()
make --no-print-directory -k "${parallel[@]}" -f "${mutants_mk}" all || true

# ----------------------------------------------------------------------------
# Verdicts, one per row; a missing one fails
# ----------------------------------------------------------------------------
results="${out}/results.txt"
: > "${results}"
bad=0
for id in "${ids[@]}"; do
    verdict=$(awk -v id="${id}" '$1 == id { print $2 }' "${out}/${id}.verdict" 2> /dev/null || true)
    echo "${id} ${verdict:-MISSING}" >> "${results}"
    case "${verdict}" in
        KILLED | EQUIVALENT) ;;
        SURVIVED)
            if grep -q "^${id}	" "${waivers}"; then
                echo "${id} survived, waived: $(grep "^${id}	" "${waivers}" | cut -f2)"
            else
                bad=1
            fi
            ;;
        *)
            echo "${id} ${verdict:-gave no verdict}"
            bad=1
            ;;
    esac
done

total=$(wc -l < "${results}")
killed=$(grep -c ' KILLED$' "${results}" || true)
equivalent=$(grep -c ' EQUIVALENT$' "${results}" || true)
echo "mutants: ${killed} of ${total} killed, ${equivalent} proved equivalent"
if [ "${total}" -eq 0 ] || [ "${bad}" -ne 0 ]; then
    echo "mutants: FAIL"
    exit 1
fi
echo "mutants: PASS"
