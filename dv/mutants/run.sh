#!/usr/bin/env bash
# run the mutants of mutants.tsv, each in its own copy of the work tree
# usage: dv/mutants/run.sh [unit or id ...]   (with neither every row runs)
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
build=$(realpath -m "${BUILD:-build}")/mutants
limit=${MUTANT_TIMEOUT:-1800}
log_limit=${MUTANT_LOG_LIMIT:-100000000}
jobs=${JOBS:-4}
table=dv/mutants/mutants.tsv
export root build limit log_limit

. dv/mutants/apply.sh
export -f copy_tree apply_fault

# one row of the table; a row whose new text is "-" runs its test on an unmutated copy
run_one() {
    local id unit file line class old new test result
    IFS=$'\t' read -r id unit file line class old new test <<< "$1"
    local dir=$build/$id
    copy_tree "$root" "$dir"

    # a line moved by later edits is found again by its text, if that text is unique
    if [ "$new" != - ] && ! apply_fault "$dir" "$file" "$line" "$old" "$new"; then
        echo "line gone" > "$dir/result"
        return
    fi

    # the open front end tells a build failure apart from a kill before the test runs
    if ! make -C "$dir" -n "$test" > /dev/null 2>&1; then
        result="no target"
    elif ! (cd "$dir" && slang --quiet -f rtl/ftb_rtl.f --top ftb_top) > "$dir/build.log" 2>&1; then
        result=error
    else
        # a test that floods its log is stopped and, like a time-out, not counted as a kill
        timeout "$limit" make -C "$dir" BUILD="$dir/build" "$test" > "$dir/test.log" 2>&1 &
        local pid=$! status
        while kill -0 "$pid" 2> /dev/null; do
            [ "$(stat -c %s "$dir/test.log" 2> /dev/null || echo 0)" -ge "$log_limit" ] && kill "$pid"
            sleep 2
        done
        wait "$pid"
        status=$?
        if [ "$(stat -c %s "$dir/test.log")" -ge "$log_limit" ]; then
            result="log limit"
        else
            case $status in
                0) result=survived ;;
                124) result=timeout ;;
                *) result=killed ;;
            esac
        fi
    fi
    echo "$result" > "$dir/result"
}
export -f run_one

units=" $* "
rows=$(awk -F '\t' -v units="$units" 'NR > 2 && (units == "  " || index(units, " " $1 " ") || index(units, " " $2 " "))' "$table")
[ -n "$rows" ] || { echo "no rows selected"; exit 1; }
tests=$(cut -f8 <<< "$rows" | sort -u)
mkdir -p "$build"

# every test also runs unmutated, so that a kill is the mutant's and not a broken test's
{
    for test in $tests; do
        printf 'base-%s\t-\t-\t-\t-\t-\t-\t%s\n' "$test" "$test"
    done
    echo "$rows"
} | xargs -d '\n' -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}

# summary
status=0
for test in $tests; do
    base=$(cat "$build/base-$test/result" 2>/dev/null || echo "not run")
    [ "$base" = survived ] && base=passes || status=1
    printf '%-6s %-28s %s\n' base "$test" "unmutated $base"
done
while IFS=$'\t' read -r id unit file line class old new test; do
    result=$(cat "$build/$id/result" 2>/dev/null || echo "not run")
    case $result in
        killed | survived)
            [ "$(cat "$build/base-$test/result" 2>/dev/null)" = survived ] || result="$result, not judged: unmutated test fails" ;;
    esac
    waiver=$(awk -F '\t' -v id="$id" '$1 == id { print $2 }' dv/mutants/waivers.tsv)
    by=$(awk -F '\t' -v id="$id" '$1 == id { print $2 }' dv/mutants/replaced.tsv)
    if [ "$result" = survived ] && [ -n "$waiver" ]; then
        result="survived, waived: $waiver"
    elif [ -n "$by" ] && { [ "$result" = survived ] || [ "$result" = killed ]; }; then
        # a replaced row stands only beside its replacement from the same file and with its proof
        if [ "$(awk -F '\t' -v id="$by" '$1 == id { print $3 }' "$table")" = "$file" ] && [ -f "dv/mutants/$id.eqy" ]; then
            result="$result, equivalent, replaced by $by"
        else
            result="$result, replaced by $by without a proof or a row of the same file"
            status=1
        fi
    elif [ "$result" != killed ]; then
        status=1
    fi
    printf '%-6s %-28s %s\n' "$id" "$file:$line" "$result"
done <<< "$rows"
exit $status
