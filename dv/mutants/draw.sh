#!/usr/bin/env bash
# Planted-fault draw

set -euo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv

# Take the number of rows to add and the seed, as in draw.sh 30 alberta-ptw-mutants, and in
# DRAW_SINCE a commit whose later lines alone are drawn from
count=${1:-30}
seed=${2:-alberta-ptw-mutants}
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Give a fixed byte stream for shuf, so that a seed and the RTL give the same rows
stream() {
  openssl enc -aes-256-ctr -pass "pass:$1" -nosalt -pbkdf2 -in /dev/zero 2>/dev/null
}

# List every fault of each statement line that is unique in its unit file
files=$(ls rtl/alb_*.v rtl/common/*.v | grep -vx rtl/alb_top.v)
awk -v OFS='\t' '
  BEGIN {
    split("eq ne and or lt gt ge le bor band bxor shl shr plus1 minus1 one zero bnot lnot", op, " ")
    n = split(" == , != , && , || , < , > , >= , <= , | , & , ^ , << , >> , + 1, - 1,1'\''b1,1'\''b0,~,!", from, ",")
    split(" != , == , || , && , <= , >= , > , < , & , | , | , >> , << , + 2, - 2,1'\''b0,1'\''b1,,", to, ",")
    op[++n] = "plus1"; from[n] = " + 1'\''b1"; to[n] = " + 2'\''d2"
    op[++n] = "minus1"; from[n] = " - 1'\''b1"; to[n] = " - 2'\''d2"
    data = "_(data|wdata|rdata|addr|tag|line|idx|index|ppn|pte|vpn|gpa|pa|va|payload|field|beat0|beat1|word)_"
    control = "_(valid|ready|state|st|en|enable|wen|grant|ack|busy|full|empty|stall|done|fire|advance|accept|push|pop|hit|miss|hold|alloc|finish|install|kill|killed|inv|poison|retry|replay|idle|any|match|count|cnt|ptr|mask|sel|fault|err|bad|start|last|wake|v|wait|req|lock|flush|free|status|beyond|pending|pend|go|stop|issue|nxt|next)_"
  }
  function trim(s) { sub(/^[ \t]+/, "", s); sub(/[ \t]+$/, "", s); return s }

  # Replace the first from that is a whole operator or literal
  function swap(s, from, to,    at, i, before, after) {
    for (at = 0; (i = index(substr(s, at + 1), from)) > 0; at += i) {
      before = at + i > 1 ? substr(s, at + i - 1, 1) : ""
      after = substr(s, at + i + length(from), 1)
      if ((from ~ /^1/ && before ~ /[0-9]/) || (from ~ /1$/ && after ~ /[0-9A-Za-z_'\'']/)) continue
      if ((from == "!" && after == "=") || (from == "~" && (after ~ /[&|^]/ || before == "^"))) continue
      if (from == " <= " && index(substr(s, 1, at + i), "(") == 0) continue
      return substr(s, 1, at + i - 1) to substr(s, at + i + length(from))
    }
    return ""
  }

  FNR == 1 { pass[FILENAME]++; depth = 0; header = 0; kind = "data" }
  pass[FILENAME] == 1 { seen[FILENAME, trim($0)]++; next }
  {
    line = trim($0)
    code = line
    sub(/ *\/\/.*/, "", code)

    # Follow the reset branch by its begin and end
    words = " " code " "
    gsub(/[^A-Za-z0-9_]+/, "  ", words)
    opened = gsub(/ begin /, "&", words)
    closed = gsub(/ end /, "&", words)
    depth = depth - closed > 0 ? depth - closed + opened : 0
    if (code ~ /^if *\( *! *[a-z_]*rst_n *\) *begin/) depth = 1

    # Take statements, not the header, declarations or structure
    if (code ~ /^module /) header = 1
    if (header) { header = code !~ /\);$/; next }
    if (code == "" || seen[FILENAME, line] != 1 || code ~ /^(\/\*|\*|`|\.|\$|#|assert|assume|cover)/ || code ~ /\($/) next
    if (code ~ /^(module|endmodule|input|output|inout|wire|reg|integer|genvar|parameter|localparam|function|endfunction|task|endtask|generate|endgenerate|endcase|always|initial|for|begin|end|else|default:? *begin)([ ;(@]|$)/ && code !~ /^(end )?else if/) next
    if (code ~ /^(end else|end else begin|else begin|\);?)$/ || code ~ /^\) [A-Za-z_0-9]+ \($/) next

    # Call a condition, a case item or a write of a control signal control, and other writes data
    target = code
    sub(/^assign +/, "", target)
    sub(/[^A-Za-z0-9_].*/, "", target)
    if (code ~ /^((end )?else )?(if|case|casez|unique case) *\(/ || code ~ /^([A-Z0-9][A-Za-z0-9_'\'', ]*|default *):/) kind = "control"
    else if (code ~ /^assign / || code ~ /^[A-Za-z_][A-Za-z0-9_]*(\[[^ ]*\])* *<?= /) kind = ("_" tolower(target) "_") ~ data ? "data" : ("_" tolower(target) "_") ~ control ? "control" : "data"

    # Leave out the reset values of data registers, which no port can see
    if (depth > 0 && kind == "data" && code !~ /^if/) next
    for (k = 1; k <= n; k++) if ((new = swap(code, from[k], to[k])) != "") print FILENAME, FNR, kind, line, op[k], trim(new substr(line, length(code) + 1))
    if (match(code, /\[[^]:[]*\]/) && substr(code, RSTART + 1, RLENGTH - 2) ~ /[^ ]/)
      print FILENAME, FNR, kind, line, "index", substr(line, 1, RSTART + RLENGTH - 2) " + 1" substr(line, RSTART + RLENGTH - 1)
  }
' $(for file in $files; do echo "$file $file"; done) >"$work/faults"

# Keep only the lines added since DRAW_SINCE, when it names a commit, so that a new feature's
# rows fall on its own lines
if [ -n "${DRAW_SINCE:-}" ]; then
  git diff -U0 "$DRAW_SINCE" -- $files | awk -v OFS='\t' '
    /^\+\+\+ b\// { file = substr($0, 7); next }
    /^@@/ { split($3, add, ","); first = substr(add[1], 2) + 0; n = add[2] == "" ? 1 : add[2] + 0
      for (k = 0; k < n; k++) print file, first + k }' >"$work/added"
  awk -F'\t' 'FNR == NR { added[$1 "\t" $2]; next } ($1 "\t" $2) in added' "$work/added" "$work/faults" >"$work/faults_new"
  mv "$work/faults_new" "$work/faults"
fi

# Draw half of the free lines from control and half from data, across the units
awk -F'\t' 'FNR == NR { if (!/^#/) taken[$2 "\t" $3]; next } !(($1 "\t" $4) in taken)' "$table" "$work/faults" >"$work/free"
cut -f1-4 "$work/free" | sort -u >"$work/lines"
echo "draw: $(wc -l <"$work/lines") lines free in $(echo "$files" | wc -l) files"
{
  awk -F'\t' '$3 == "control"' "$work/lines" | shuf -n $((count / 2)) --random-source=<(stream "$seed/control")
  awk -F'\t' '$3 == "data"' "$work/lines" | shuf -n $((count - count / 2)) --random-source=<(stream "$seed/data")
} | sort -t$'\t' -k1,1 -k2,2n >"$work/drawn"
[ "$(wc -l <"$work/drawn")" = "$count" ] || { echo "draw: only $(wc -l <"$work/drawn") lines drawn, $count wanted" && exit 1; }

# Pick one fault of each line and add its row, with the unit test named after the file first
# Take an id above every id of the table, the retired ids of its header included
id=$(grep -o '\bm[0-9][0-9]*\b' "$table" | awk 'substr($1, 2) + 0 > max { max = substr($1, 2) + 0 } END { print max + 1 }')
while IFS=$'\t' read -r file number kind text; do
  fault=$(awk -F'\t' -v file="$file" -v number="$number" '$1 == file && $2 == number { print $5 "\t" $6 }' "$work/free" |
    shuf -n 1 --random-source=<(stream "$seed/$file/$text"))
  own=$(basename "$file" .v)
  test=$(grep -lxF "$file" dv/unit/*/files.f | grep -v /mut_ | cut -d/ -f3 | sort |
    awk -v own="${own#alb_}" '{ all[NR] = $0 } $0 == own { mine = $0 } END { print mine != "" ? mine : NR ? all[1] : "-" }')
  printf 'm%02d\t%s\t%s\t%s\t%s\t%s\tactive\n' "$id" "$file" "$text" "${fault#*$'\t'}" "$kind" "$test" >>"$table"
  echo "draw: m$id $kind ${fault%%$'\t'*} $file:$number ($test)"
  id=$((id + 1))
done <"$work/drawn"
