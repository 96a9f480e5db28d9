# shared by run.sh and probes.sh: a copy of the work tree and a one-line fault applied to it
# (sourced, not run)

# copy_tree ROOT DIR: the files of the work tree at ROOT that git tracks or would track, into a
# fresh DIR
copy_tree() {
    local root=$1 dir=$2
    rm -rf "$dir" && mkdir -p "$dir"
    git -C "$root" ls-files -co --exclude-standard | rsync -a --files-from=- "$root/" "$dir/"
}

# apply_fault DIR FILE LINE OLD NEW: replace the line of DIR/FILE that reads OLD (without its
# indentation) by NEW, keeping the indentation. Runs of spaces compare as one, so a line that the
# formatter realigned is still found. The line is looked for at LINE first (give - for none) and
# otherwise by its text, which must then be unique; returns 1 when it is not found.
apply_fault() {
    local dir=$1 file=$2 line=$3 old=$4 new=$5 squeeze='s/^[[:space:]]*//; s/[[:space:]]*$//; s/[[:space:]]\+/ /g'
    old=$(sed "$squeeze" <<< "$old")
    if [ "$line" = - ] || [ "$(sed -n "${line}p" "$dir/$file" | sed "$squeeze")" != "$old" ]; then
        local found
        found=$(sed "$squeeze" "$dir/$file" | grep -nxF -- "$old" | cut -d: -f1)
        [ "$(wc -w <<< "$found")" -eq 1 ] || return 1
        line=$found
    fi
    NEW=$new awk -v n="$line" 'NR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } 1' \
        "$dir/$file" > "$dir/mutated" && mv "$dir/mutated" "$dir/$file"
}
