#!/usr/bin/env bash
# prove surviving mutants equivalent to the unmutated design with eqy, each in its own folder
# usage: dv/mutants/equiv.sh [id ...]   (with no id every row with a job file runs)
set -uo pipefail
cd "$(dirname "$0")/../.."
build=$(realpath -m "${BUILD:-build}")/mutants-equiv
table=dv/mutants/mutants.tsv
limit=${EQUIV_TIMEOUT:-1200}
jobs=${EQUIV_JOBS:-1}

. dv/mutants/apply.sh

ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
    for config in dv/mutants/m*.eqy; do
        ids+=("$(basename "$config" .eqy)")
    done
fi

status=0
for id in "${ids[@]}"; do
    IFS=$'\t' read -r _ _ file line _ old new _ < <(awk -F '\t' -v id="$id" '$1 == id' "$table")
    dir=$build/$id
    if [ -z "${file:-}" ] || [ ! -f "dv/mutants/$id.eqy" ]; then
        printf '%-6s %s\n' "$id" "no row or no job file"
        status=1
        continue
    fi
    rm -rf "$dir" && mkdir -p "$dir/gold" "$dir/gate"
    cp -r rtl "$dir/gold/" && cp -r rtl "$dir/gate/"
    cp dv/mutants/*.sv "$dir/gold/" 2> /dev/null
    cp dv/mutants/*.sv "$dir/gate/" 2> /dev/null

    # the row's line, found again by its text when later edits moved it, as run.sh does
    if ! apply_fault "$dir/gate" "$file" "$line" "$old" "$new"; then
        printf '%-6s %s\n' "$id" "line gone"
        status=1
        continue
    fi
    line=$(cmp "$file" "$dir/gate/$file" | sed -n 's/.* line //p')
    if [ -z "$line" ]; then
        printf '%-6s %s\n' "$id" "not applied"
        status=1
        continue
    fi

    # only eqy's own PASS with every partition passed counts; a failed, unknown or timed-out
    # partition, a crash or the time limit is no proof, and neither is a rule that names nothing
    # or an undriven net, which eqy sets undefined and then counts as agreeing
    cp "dv/mutants/$id.eqy" "$dir/"
    start=$SECONDS
    (cd "$dir" && timeout -k 30 "$limit" eqy -j "$jobs" -f "$id.eqy" -d work > eqy.log 2>&1)
    code=$?
    seconds=$((SECONDS - start))
    work=$dir/work
    total=$(wc -l < "$work/summary_targets.list" 2> /dev/null || echo 0)
    passed=0
    if [ "$total" -gt 0 ]; then
        passed=$(cd "$work" && xargs cat < summary_targets.list 2> /dev/null | grep -c '^PASS')
    fi
    if [ "$code" -eq 124 ] || [ "$code" -eq 137 ]; then
        result="not proved, time limit of $limit s"
    elif [ "$code" -ne 0 ] || [ ! -f "$work/PASS" ] || ! grep -q 'DONE (PASS, rc=0)' "$dir/eqy.log"; then
        result="not proved, $passed of $total partitions"
    elif [ "$passed" -ne "$total" ]; then
        result="not proved, $passed of $total partitions"
    elif grep -q 'Cannot find' "$dir/eqy.log"; then
        result="not proved, a rule of $id.eqy names nothing"
    elif grep -q 'has no driver' "$dir/eqy.log"; then
        result="not proved, an undriven net would compare as don't-care"
    else
        result="equivalent, $total partitions"
    fi
    [[ $result == equivalent* ]] || { status=1; result="$result (see $dir/eqy.log)"; }
    printf '%-6s %-32s %-6s %s\n' "$id" "$file:$line" "${seconds}s" "$result"
done
exit $status
