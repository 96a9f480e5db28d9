#!/usr/bin/env bash
# run the assertion probes of dv/tests/cases/ftb_assert_probes.tsv, each in its own copy of the
# work tree: a probe passes when its test fails with its assertion's message in the log
# usage: dv/mutants/probes.sh [id ...]   (with none every row runs)
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
build=$(realpath -m "${BUILD:-build}")/probes
limit=${PROBE_TIMEOUT:-1800}
jobs=${JOBS:-4}
table=dv/tests/cases/ftb_assert_probes.tsv
export root build limit

. dv/mutants/apply.sh
export -f copy_tree apply_fault

# one row of the table; a row whose new text is "-" runs its test on an unchanged copy
probe_one() {
    local id file old new test name status
    IFS=$'\t' read -r id file old new test name <<< "$1"
    local dir=$build/$id
    copy_tree "$root" "$dir"

    if [ "$new" != - ] && ! apply_fault "$dir" "$file" - "$old" "$new"; then
        echo "line gone" > "$dir/result"
        return
    fi
    if ! (cd "$dir" && slang --quiet -f rtl/ftb_rtl.f --top ftb_top) > "$dir/build.log" 2>&1; then
        echo "error" > "$dir/result"
        return
    fi
    timeout "$limit" make -C "$dir" BUILD="$dir/build" "$test" > "$dir/test.log" 2>&1
    status=$?
    # the assertion macros end their message with ": name"
    if [ $status = 0 ]; then
        echo passed > "$dir/result"
    elif [ $status = 124 ]; then
        echo timeout > "$dir/result"
    elif grep -Eq "(ERROR|Error).*: $name\$" "$dir/test.log"; then
        echo fired > "$dir/result"
    else
        echo "failed without $name" > "$dir/result"
    fi
}
export -f probe_one

ids=" $* "
rows=$(awk -F '\t' -v ids="$ids" '!/^#/ && NR > 2 && (ids == "  " || index(ids, " " $1 " "))' "$table")
[ -n "$rows" ] || { echo "no rows selected"; exit 1; }
tests=$(cut -f5 <<< "$rows" | sort -u)
mkdir -p "$build"

# every test also runs unchanged, so that a failure is the probe's and not a broken test's
{
    for test in $tests; do
        printf 'base-%s\t-\t-\t-\t%s\t-\n' "$test" "$test"
    done
    echo "$rows"
} | xargs -d '\n' -P "$jobs" -I{} bash -c 'probe_one "$1"' _ {}

# summary
status=0
for test in $tests; do
    base=$(cat "$build/base-$test/result" 2> /dev/null || echo "not run")
    [ "$base" = passed ] || status=1
    printf '%-6s %-24s %s\n' base "$test" "unchanged $base"
done
while IFS=$'\t' read -r id file old new test name; do
    result=$(cat "$build/$id/result" 2> /dev/null || echo "not run")
    [ "$(cat "$build/base-$test/result" 2> /dev/null)" = passed ] || result="$result, not judged: unchanged test fails"
    [ "$result" = fired ] || status=1
    printf '%-6s %-24s %-22s %s\n' "$id" "$name" "$test" "$result"
done <<< "$rows"
exit $status
