#!/usr/bin/env bash
# ============================================================================
# run_one.sh : build and test one mutant in its own copy
# ============================================================================
# Usage: run_one.sh OUT ID
# Prints the mutant's verdict: KILLED, SURVIVED, NOBUILD, TIMEOUT or GONE. A
# TEST ending in .eqy is an equivalence proof of the mutant against the
# original file, and its verdict is EQUIVALENT or NOTPROVED.
set -uo pipefail
cd "$(dirname "$0")/../.."

out="$1" id="$2"
table=dv/mutants/mutants.tsv
row=$(grep -v '^#' "${table}" | awk -F'\t' -v id="${id}" '$1 == id')
if [ -z "${row}" ]; then
    echo "${id} NOROW"
    exit 0
fi
IFS=$'\t' read -r _ _ file line _ old new test <<< "${row}"

dir="${out}/${id}"
rm -rf "${dir}"
mkdir -p "${dir}"
tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "${dir}"

if ! python3 dv/mutants/apply.py "${dir}/${file}" "${line}" "${old}" "${new}"; then
    echo "${id} GONE"
    exit 0
fi

# slang elaborates the whole design in seconds, where a Verilator lint takes
# most of a minute
if ! (cd "${dir}" && slang -q --top gk_slc -f rtl/gk_slc_large.f > mutant_build.log 2>&1); then
    echo "${id} NOBUILD"
    exit 0
fi

if [[ "${test}" == *.eqy ]]; then
    mkdir -p "${dir}/gold/$(dirname "${file}")"
    cp "${file}" "${dir}/gold/${file}"
    if (cd "${dir}" && timeout 600 eqy -f -j 2 -d eqy_work "${test}" > mutant_test.log 2>&1) &&
        grep -q "Successfully proved designs equivalent" "${dir}/mutant_test.log"; then
        echo "${id} EQUIVALENT"
    else
        echo "${id} NOTPROVED"
    fi
    rm -rf "${dir}/eqy_work"
    exit 0
fi

# The test command may carry arguments, so it is split on spaces. A test
# that fails to build, fails lint or runs out of wall-clock time has not
# caught the fault, so only a failing check counts as a kill. The test
# stops at its first failure, which is all a kill needs, and a unit test
# skips its lint steps, because a lint failure would not count. Its
# wall-clock limit is MUTANT_WALL_LIMIT seconds, 1800 unless set for a
# loaded machine.
(cd "${dir}" && GK_FIRST_FAIL=1 GK_NO_LINT=1 timeout "${MUTANT_WALL_LIMIT:-1800}" bash ${test} > mutant_test.log 2>&1)
code=$?
if [ "${code}" -eq 0 ]; then
    echo "${id} SURVIVED"
elif [ "${code}" -eq 124 ] || grep -q 'wall-clock limit' "${dir}/mutant_test.log"; then
    echo "${id} TIMEOUT"
elif grep -Eq '^FAIL (build|verilator lint|slang|setup)' "${dir}/mutant_test.log"; then
    echo "${id} NOBUILD"
else
    echo "${id} KILLED"
fi
rm -rf "${dir}/build"
