#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw mutant lines across the units and pick their faults
# ============================================================================
# Usage: draw.sh COUNT SEED FIRST_ID SOURCE... > rows
# A source is a unit (every file of rtl/UNIT) or one file with an optional
# list of line ranges (rtl/tag/gk_tag_resolve.v:516-587,600-610), so that a
# draw can be held to the lines of one change. Lines are drawn with shuf
# from a fixed random source. Half the rows come from control lines, half
# from data lines. Each row takes the first operator of the fixed list
# below that applies to its line. Loop headers are never drawn, because a
# changed bound over a fixed array changes no decision, and neither is a
# line that already has a row in the table.
set -euo pipefail

count="${1:?count}"
seed="${2:?seed}"
first_id="${3:?first id}"
shift 3
sources=("$@")

# ----------------------------------------------------------------------------
# Fixed operator list: pattern @ replacement, tried in order
# ----------------------------------------------------------------------------
operators=(
    ' == @ != '
    ' != @ == '
    ' && @ || '
    ' || @ && '
    ' >= @ > '
    ' < @ <= '
    ' > @ >= '
    " + 1'b1@ - 1'b1"
    " - 1'b1@ + 1'b1"
    "1'b1;@1'b0;"
    "1'b0;@1'b1;"
    ' !@ '
)

control_words='valid|ready|busy|grant|credit|_ok|done|head|full|empty|state|pop|push|fire|load|hold|stall|take'

random_source() {
    openssl enc -aes-256-ctr -pass "pass:${seed}" -nosalt -pbkdf2 < /dev/zero 2> /dev/null
}

# Candidate lines: logic statements with an operator the list can change
in_ranges() {
    local ranges="$1"
    awk -v ranges="${ranges}" 'BEGIN {
        count = split(ranges, parts, ",")
        for (index_ = 1; index_ <= count; index_++) {
            split(parts[index_], bounds, "-")
            if (bounds[2] == "") bounds[2] = bounds[1]
            printf "%d %d\n", bounds[1], bounds[2]
        }
    }'
}

candidates() {
    local source unit file ranges first last files
    for source in "${sources[@]}"; do
        ranges="1-999999"
        if [[ "${source}" == */* ]]; then
            file="${source%%:*}"
            [[ "${source}" == *:* ]] && ranges="${source#*:}"
            unit="$(basename "$(dirname "${file}")")"
            files=("${file}")
        else
            unit="${source}"
            files=(rtl/"${unit}"/*.v)
        fi
        for file in "${files[@]}"; do
            while read -r first last; do
                awk -v file="${file}" -v unit="${unit}" -v first="${first}" -v last="${last}" '
                    NR < first || NR > last { next }
                    /^[[:space:]]*\/\// { next }
                    /^[[:space:]]*for[[:space:]]*\(/ { next }
                    /assign|<=|=/ && !/localparam|parameter|input|output|wire \[|reg \[|integer|genvar/ {
                        if ($0 ~ / == | != | && | \|\| | >= | < | > |\+ 1.b1|- 1.b1|1.b[01];| !/) {
                            print unit "\t" file "\t" NR
                        }
                    }' "${file}"
            done < <(in_ranges "${ranges}")
        done
    done
}

# Lines with a row already, as file and text
declare -A drawn
while IFS=$'\t' read -r _ _ file _ _ old _; do
    drawn["${file}|${old}"]=1
done < <(grep -v '^#' dv/mutants/mutants.tsv)

pick() {
    local class="$1" want="$2"
    candidates | while IFS=$'\t' read -r unit file line; do
        text="$(sed -n "${line}p" "${file}")"
        [ -z "${drawn["${file}|$(echo "${text}" | sed -e 's/^[[:space:]]*//')"]:-}" ] || continue
        if echo "${text}" | grep -Eq "${control_words}"; then
            kind=control
        else
            kind=data
        fi
        [ "${kind}" = "${class}" ] && printf '%s\t%s\t%s\n' "${unit}" "${file}" "${line}"
    done | shuf --random-source=<(random_source) | head -n "${want}"
}

for source in "${sources[@]}"; do
    file="${source%%:*}"
    [[ "${source}" == */* ]] || file="rtl/${source}"
    [ -e "${file}" ] || { echo "draw.sh: ${file} not found" >&2; exit 1; }
done

id="${first_id}"
half=$(( count / 2 ))
for class in control data; do
    want="${half}"
    [ "${class}" = data ] && want=$(( count - half ))
    while IFS=$'\t' read -r unit file line; do
        text="$(sed -n "${line}p" "${file}")"
        for op in "${operators[@]}"; do
            from="${op%%@*}"
            to="${op#*@}"
            if [[ "${text}" == *"${from}"* ]]; then
                old="$(echo "${text}" | sed -e 's/^[[:space:]]*//')"
                new="${old/"${from}"/"${to}"}"
                printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "${id}" "${unit}" "${file}" "${line}" "${class}" "${old}" "${new}"
                id=$(( id + 1 ))
                break
            fi
        done
    done < <(pick "${class}" "${want}")
done
