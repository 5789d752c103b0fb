#!/usr/bin/env bash
# ============================================================================
# run_one.sh : build and test one mutant in its own copy
# ============================================================================
# Usage: run_one.sh OUT ID FILE LINE OLD NEW TEST
# Prints the mutant's verdict: KILLED, SURVIVED, NOBUILD, TIMEOUT or GONE. A
# TEST ending in .eqy is an equivalence proof of the mutant against the
# original file, and its verdict is EQUIVALENT or NOTPROVED.
set -uo pipefail

out="$1" id="$2" file="$3" line="$4" old="$5" new="$6" test="$7"
dir="${out}/${id}"
rm -rf "${dir}"
mkdir -p "${dir}"
tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "${dir}"

if ! python3 dv/mutants/apply.py "${dir}/${file}" "${line}" "${old}" "${new}"; then
    echo "${id} GONE"
    exit 0
fi

if ! (cd "${dir}" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style \
          rtl/lint/waivers.vlt -f rtl/gk_slc_large.f --top-module gk_slc > mutant_build.log 2>&1); then
    echo "${id} NOBUILD"
    exit 0
fi

if [[ "${test}" == *.eqy ]]; then
    mkdir -p "${dir}/gold/$(dirname "${file}")"
    cp "${file}" "${dir}/gold/${file}"
    if (cd "${dir}" && timeout 1800 eqy -f -d eqy_work "${test}" > mutant_test.log 2>&1) &&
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
# caught the fault, so only a failing check counts as a kill.
(cd "${dir}" && timeout 1800 bash ${test} > mutant_test.log 2>&1)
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
