#!/usr/bin/env bash
# prove surviving mutants equivalent to the unmutated design, each in its own folder
# usage: dv/mutants/equiv.sh [id ...]   (with no id every row with a config runs)
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
build=$(realpath -m "${BUILD:-build}")/mutants-equiv
table=dv/mutants/mutants.tsv
limit=${EQUIV_TIMEOUT:-1200}

ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
    for config in dv/mutants/m*.ys; do
        ids+=("$(basename "$config" .ys)")
    done
fi

status=0
for id in "${ids[@]}"; do
    IFS=$'\t' read -r _ _ file line _ old new _ < <(awk -F '\t' -v id="$id" '$1 == id' "$table")
    dir=$build/$id
    rm -rf "$dir" && mkdir -p "$dir/gold" "$dir/gate"
    cp -r rtl "$dir/gold/" && cp -r rtl "$dir/gate/"
    cp dv/mutants/*.sv "$dir/gold/" 2> /dev/null
    cp dv/mutants/*.sv "$dir/gate/" 2> /dev/null

    # the row's line, found again by its text when later edits moved it, as run.sh does
    if [ "$(sed -n "${line}p" "$file" | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')" != "$old" ]; then
        found=$(sed 's/^[[:space:]]*//; s/[[:space:]]*$//' "$file" | grep -nxF -- "$old" | cut -d: -f1)
        if [ "$(wc -w <<< "$found")" -ne 1 ]; then
            printf '%-6s %s\n' "$id" "line gone"
            status=1
            continue
        fi
        line=$found
    fi
    NEW=$new awk -v n="$line" 'NR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } 1' \
        "$file" > "$dir/gate/$file"
    if cmp -s "$file" "$dir/gate/$file"; then
        printf '%-6s %s\n' "$id" "not applied"
        status=1
        continue
    fi

    # only a clean exit counts: equiv_status -assert stops on any unproven point
    cp "dv/mutants/$id.ys" "dv/mutants/$id.unmatched" "$dir/"
    if (cd "$dir" && timeout "$limit" yosys -q -l equiv.log "$id.ys" > /dev/null 2>&1); then
        result=equivalent
    else
        result="not proved (see $dir/equiv.log)"
        status=1
    fi
    printf '%-6s %-28s %s\n' "$id" "$file:$line" "$result"
done
exit $status
