#!/usr/bin/env bash
# draw the mutant table once; the first draw stands, so do not rerun to get another set
# usage: dv/mutants/draw.sh              the first draw
#        dv/mutants/draw.sh add N CLASS [UNIT]  a later draw that appends N rows of one class,
#                                               from one unit's files when UNIT is given
#        dv/mutants/draw.sh add N CLASS FILE    the same from one file (rtl/ftb_NAME.sv or ftb_NAME)
set -euo pipefail
cd "$(dirname "$0")/../.."

out=dv/mutants/mutants.tsv
per_class=15

files=$(ls rtl/ftb_*.sv | grep -v -e ftb_pkg.sv -e ftb_top.sv -e 'ftb_ram_' -e ftb_fifo.sv -e ftb_rst_sync.sv)

# every candidate line with its class and its fault, "-" where no operator applies
candidates=$(python3 - $files <<'PY'
import re, sys

CONTROL = re.compile(r'valid|ready|state|count|cnt|credit|ptr|pointer|flag|grant|free|busy|done|held|'
                     r'queued|dead|pending|full|empty|stall|start|last|first|wake|ack|req|issue|pick|'
                     r'push|pop|open|idle|busy|error|rst|enable|_en\b', re.I)
SKIP_START = re.compile(r'^(`|module\b|endmodule|package\b|endpackage|import\b|localparam\b|parameter\b|'
                        r'typedef\b|logic\b|wire\b|reg\b|bit\b|int\b|integer\b|genvar\b|input\b|output\b|'
                        r'inout\b|function\b|endfunction|task\b|endtask|always|initial\b|generate|'
                        r'endgenerate|begin\b|end\b|endcase|else\b\s*(begin)?\s*$|default\s*:\s*;?$|[}]|/\*|for\s*\(\s*genvar|'
                        r'\.|\)|\(|#|assert|assume|cover|property|ftb_\w+\s*(#|\w+\s*\())')
DECL = re.compile(r'(localparam|parameter|typedef|logic|wire|reg|bit|int|integer|genvar)\b')
USER_DECL = re.compile(r'\w+(::\w+)?(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*(,\s*\w+\s*)*;$')
ASSIGN = re.compile(r"^((?:\w+\s*:\s*)?(?:assign\s+)?[\w.\[\]{}:', +-]+?\s*(?:<=|=)\s*)(.+);$")

def unit(path):
    name = path[len('rtl/ftb_'):-3]
    for key in ('marcher', 'raytable', 'writeback', 'raygen', 'binner', 'compositor', 'tagmgr', 'job', 'axi', 'hint'):
        if name.startswith(key):
            return key
    return {'recip_seed': 'raygen', 'rsqrt_seed': 'raygen', 'exp2': 'compositor',
            'level_engine': 'encoder', 'feature_store': 'encoder', 'encoder': 'encoder'}.get(
                name, 'fp16' if name.startswith('fp16') else None)

def depths(code):
    # depth of round and square brackets at every character
    paren = square = 0
    out = []
    for c in code:
        if c in ')':
            paren -= 1
        if c in ']':
            square -= 1
        out.append((paren, square))
        if c == '(':
            paren += 1
        if c == '[':
            square += 1
    return out

def assignment_at(code, d):
    # position of the first assignment operator at depth zero, or -1
    for i, c in enumerate(code):
        if d[i] != (0, 0) or c != '=' and code[i:i + 2] != '<=':
            continue
        if code[i:i + 2] == '<=':
            return i
        if code[i - 1:i] in '=!<>' or code[i + 1:i + 2] == '=':
            continue
        return i
    return -1

def bump(m):
    width, base, digits = int(m.group(1)), m.group(2), m.group(3).replace('_', '')
    value = int(digits, {'d': 10, 'h': 16, 'b': 2}[base]) + 1
    if value >= 1 << width:
        return None
    text = {'d': str(value), 'h': format(value, 'X'), 'b': format(value, 'b')}[base]
    return f"{width}'{base}{text}"

OPS = [
    (r'(?<![=!<>])==(?!=)', '!='),
    (r'!=(?!=)', '=='),
    (r'&&', '||'),
    (r'\|\|', '&&'),
    (r'(?<!<)<=', '<'),
    (r'(?<![>=])>=', '>'),
    (r'(?<!<)<(?![<=])', '<='),
    (r'(?<![->=])>(?![>=])', '>='),
    (r'(?<!>)>>(?![>=])', '<<'),
    (r'(?<!<)<<(?![<=])', '>>'),
    (r"(?<![+'])\+(?![+:=])", '-'),
    (r"(?<![-'])-(?![-:=>])", '+'),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r'~', ''),
    (r'!(?!=)', ''),
    (r"(?<![\w'])(\d+)'([dhb])([0-9a-fA-F_]+)", bump),
]

def mutate(code):
    d = depths(code)
    nba = assignment_at(code, d)
    nba = nba if code[nba:nba + 2] == '<=' else -1
    label = re.match(r"[\w']+\s*:(?!:)", code)
    for pattern, repl in OPS:
        for m in re.finditer(pattern, code):
            i = m.start()
            # case labels, part-select and index arithmetic are left alone, as is the nonblocking assignment
            if d[i][1] > 0 or i == nba or label and i < label.end():
                continue
            new = repl(m) if callable(repl) else repl
            if new is None:
                continue
            return code[:i] + new + code[m.end():]
    m = ASSIGN.match(code)
    if m and m.group(2).strip() != "'0" and m.group(2).count('(') == m.group(2).count(')'):
        return m.group(1) + "'0;"
    return None

for path in sys.argv[1:]:
    header = macro = decl = checks = 0
    for number, raw in enumerate(open(path), 1):
        text = raw.strip()
        code = text.split('//')[0].strip()
        # module headers, assertion blocks, macro calls and declarations over several lines
        if code.startswith('module'):
            header = 1
        if header:
            header = not re.search(r'\);\s*$', code)
            continue
        if code.startswith('`ifndef FTB_NO_ASSERT'):
            checks = 1
        if checks:
            checks = not code.startswith('`endif')
            continue
        if macro:
            macro += code.count('(') - code.count(')')
            continue
        if code.startswith('`'):
            macro = code.count('(') - code.count(')')
            continue
        if decl:
            decl = not code.endswith(';')
            continue
        if DECL.match(code) or USER_DECL.match(code):
            decl = not code.endswith(';')
            continue
        if not code or SKIP_START.match(code) or not re.search(r'[=<>!~&|^+\-*{}?]|\bif\b|\bcase\b', code):
            continue
        control = re.match(r'(\w+\s*:\s*)?(end\s+)?(else\s+)?(if|case|unique|priority|for|while)\b', code) \
            or CONTROL.search(code)
        name = unit(path)
        if name in ('job', 'axi'):
            regs = re.search(r'\bp[a-z]+_[io]\b|pready|pslverr|prdata|\bword\b|read_word|merged|write_en|'
                             r'strobe|access|addr_|\bW_|irq_', code) or 'perf' in path
            test = 'top-regs' if regs else 'top-small'
        else:
            seeded = ('marcher', 'raytable', 'compositor', 'tagmgr', 'raygen')
            test = 'unit-' + name + ('-1' if name in seeded else '')
        new = mutate(code)
        new = '-' if new is None else new + text[len(code):]
        print('\t'.join([name, path, str(number), 'control' if control else 'data', text, new, test]))
PY
)

# a later draw: its own byte stream, lines already in the table skipped, rows appended
if [ "${1:-}" = add ]; then
    count=$2
    class=$3
    pick=${4:-}
    part=unit
    case $pick in
        rtl/*.sv) part=file ;;
        ftb_*) pick=rtl/$pick.sv part=file ;;
    esac
    if [ $part = file ] && ! grep -qxF -- "$pick" <<< "$files"; then
        echo "$pick holds no candidate lines"
        exit 1
    fi

    # a file's draw passes over two kinds of line: one whose text repeats in its file, because
    # run.sh cannot find it again once it moves, and a loop header whose fault turns its bound
    # from < to <=, because the added pass only writes outside the array and the write is dropped
    repeated=$(for file in $files; do
        sed 's/^[[:space:]]*//; s/[[:space:]]*$//' "$file" | sort | uniq -d | sed "s|^|$file\t|"
    done)

    next=$(awk -F '\t' 'NR > 2 { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$out")
    added=$(awk -F '\t' 'NR > 2 { print $3 "\t" $6 }' "$out" |
        awk -F '\t' -v OFS='\t' 'NR == FNR { seen[$1 "\t" $2] = 1; next } !(($2 "\t" $5) in seen)' - \
            <(shuf --random-source=<(yes "foulard-tbr-mutants-$next") <<< "$candidates") |
        awk -F '\t' -v n="$count" -v class="$class" -v pick="$pick" -v part="$part" '
            NR == FNR { repeated[$1 "\t" $2] = 1; next }
            $6 != "-" && $4 == class && taken < n && (pick == "" || part == "unit" && $1 == pick ||
                part == "file" && $2 == pick && !(($2 "\t" $5) in repeated) &&
                !($5 ~ /^for *\(/ && index($6, "<=") && !index($5, "<="))) { taken++; print }' \
            <(echo "$repeated") -)
    taken=$(grep -c . <<< "$added" || true)
    if [ "$taken" -lt "$count" ]; then
        echo "only $taken $class lines left to draw from ${pick:-the design}, nothing appended"
        exit 1
    fi
    awk -F '\t' -v first="$next" '{ printf "m%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n", first + NR - 1, $1, $2, $3, $4, $5, $6, $7 }' \
        <<< "$added" >> "$out"
    echo "appended $count $class rows to $out"
    exit 0
fi

# one shuffle from a fixed byte stream, then walk it and keep the first lines of each class that mutate
drawn=$(shuf --random-source=<(yes foulard-tbr-mutants) <<< "$candidates" |
    awk -F '\t' -v n="$per_class" '$6 != "-" && taken[$4] < n { taken[$4]++; print }')

{
    printf '# deliberate test bugs: each row is applied to a copy of the repository by run.sh, never to the working tree\n'
    printf 'id\tunit\tfile\tline\tclass\told\tnew\ttest\n'
    awk -F '\t' -v OFS='\t' '{ printf "m%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n", NR, $1, $2, $3, $4, $5, $6, $7 }' <<< "$drawn"
} > "$out"

echo "$(grep -c . <<< "$candidates") candidate lines, $(awk -F '\t' '$6 == "-"' <<< "$candidates" | grep -c .) without an operator"
echo "wrote $out"
