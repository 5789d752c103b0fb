#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each enabled mutant to a copy and run its test
# ============================================================================
# A mutant is killed when its test fails. A row whose test is an eqy script
# passes only when the proof finishes with the mutant equivalent. A mutant
# that does not build, or whose line is gone, is reported and fails the run
# so the table is kept current. Survivors fail the run unless waived with a
# reason.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
units_file=dv/mutants/units.txt
waivers=dv/mutants/waivers.tsv
out=build/mutants
jobs="${JOBS:-$(nproc)}"
mkdir -p "${out}"

for file in "${table}" "${units_file}"; do
    [ -f "${file}" ] || { echo "mutants: ${file} missing"; exit 1; }
done

mapfile -t enabled < <(grep -v '^#' "${units_file}" | sed '/^$/d')
if [ "${#enabled[@]}" -eq 0 ]; then
    echo "mutants: no unit enabled"
    exit 1
fi

results="${out}/results.txt"
: > "${results}"
grep -v '^#' "${table}" | sed '/^$/d' | while IFS=$'\t' read -r id unit file line class old new test; do
    for unit_on in "${enabled[@]}"; do
        if [ "${unit}" = "${unit_on}" ]; then
            printf '%s\0%s\0%s\0%s\0%s\0%s\0' "${id}" "${file}" "${line}" "${old}" "${new}" "${test}"
        fi
    done
done | xargs -0 -n 6 -P "${jobs}" bash dv/mutants/run_one.sh "${out}" | tee -a "${results}"

total=$(wc -l < "${results}")
killed=$(grep -c ' KILLED$' "${results}" || true)
equivalent=$(grep -c ' EQUIVALENT$' "${results}" || true)
bad=0
while read -r id verdict; do
    case "${verdict}" in
        KILLED | EQUIVALENT) ;;
        SURVIVED)
            if grep -q "^${id}	" "${waivers}" 2> /dev/null; then
                echo "${id} survived, waived: $(grep "^${id}	" "${waivers}" | cut -f2)"
            else
                bad=1
            fi
            ;;
        *) bad=1 ;;
    esac
done < "${results}"

echo "mutants: ${killed} of ${total} killed, ${equivalent} proved equivalent"
if [ "${total}" -eq 0 ] || [ "${bad}" -ne 0 ]; then
    echo "mutants: FAIL"
    exit 1
fi
echo "mutants: PASS"
