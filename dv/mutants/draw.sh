#!/usr/bin/env bash
# Mutation draw

set -euo pipefail
cd "$(dirname "$0")/../.."

usage() {
  cat <<'EOF'
Usage: bash dv/mutants/draw.sh [--seed TEXT] [--count N] [--table FILE] [RTL FILE...]

Lines are drawn with shuf from a fixed random stream, so the same seed and the
same RTL give the same rows. Half of the rows come from control lines and half
from data path lines. A table that already has rows only gains new ones, with
the ids continuing and no line drawn twice. The default files are every unit
file in rtl/ and rtl/common/ but the top level.
EOF
}

seed=alberta-ptw-mutants
count=30
table=dv/mutants/mutants.tsv
files=()

# Read the options
while [ $# -gt 0 ]; do
  case "$1" in
    --seed)
      seed=$2
      shift 2
      ;;
    --count)
      count=$2
      shift 2
      ;;
    --table)
      table=$2
      shift 2
      ;;
    -h | --help)
      usage
      exit 0
      ;;
    *)
      files+=("$1")
      shift
      ;;
  esac
done

# Take every unit file but the top level by default
if [ ${#files[@]} -eq 0 ]; then
  for f in rtl/alb_*.v rtl/common/*.v; do
    [ "$f" = rtl/alb_top.v ] && continue
    files+=("$f")
  done
fi

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Give a fixed byte stream for shuf
stream() {
  openssl enc -aes-256-ctr -pass "pass:$1" -nosalt -pbkdf2 -in /dev/zero 2>/dev/null
}

# Name the unit test of an RTL file
test_of() {
  local file=$1 stem units=()
  stem=$(basename "$file" .v)
  stem=${stem#alb_}
  for list in dv/unit/*/files.f; do
    local unit
    unit=$(basename "$(dirname "$list")")
    case "$unit" in mut_*) continue ;; esac
    grep -qxF "$file" "$list" && units+=("$unit")
  done
  if [ ${#units[@]} -eq 0 ]; then
    echo "-"
    return
  fi
  for unit in "${units[@]}"; do
    if [ "$unit" = "$stem" ]; then
      echo "$unit"
      return
    fi
  done
  printf '%s\n' "${units[@]}" | sort | head -1
}

# List the candidate lines and every fault each one takes
list_sites() {
  awk -v OFS='\t' '
    function trim(s) {
      sub(/^[ \t]+/, "", s)
      sub(/[ \t]+$/, "", s)
      return s
    }

    # Replace the first occurrence of a literal string
    function swap(s, from, to,    i) {
      i = index(s, from)
      if (i == 0) return ""
      return substr(s, 1, i - 1) to substr(s, i + length(from))
    }

    # Turn the first less-or-equal inside parentheses into less-than, leaving
    # the nonblocking assignment alone
    function relational_le(s,    i, n, depth, c) {
      n = length(s)
      depth = 0
      for (i = 1; i <= n; i++) {
        c = substr(s, i, 1)
        if (c == "(") depth++
        if (c == ")") depth--
        if (depth > 0 && substr(s, i, 4) == " <= ") return substr(s, 1, i) "<" substr(s, i + 3)
      }
      return ""
    }

    # Step a literal 1 after a plus or minus to 2
    function step(s, sign,    i, j, s2, next_char) {
      i = index(s, " " sign " 1'\''b1")
      if (i > 0) return substr(s, 1, i + 2) "2'\''d2" substr(s, i + 7)
      i = index(s, " " sign " 1")
      while (i > 0) {
        next_char = substr(s, i + 4, 1)
        if (next_char !~ /[0-9'\''_A-Za-z]/) return substr(s, 1, i + 2) "2" substr(s, i + 4)
        s2 = substr(s, i + 4)
        j = index(s2, " " sign " 1")
        if (j == 0) return ""
        i = i + 3 + j
      }
      return ""
    }

    # Flip a one-bit constant that is not part of a wider literal
    function flip_bit(s, from, to,    i, before) {
      i = index(s, from)
      if (i == 0) return ""
      before = (i > 1) ? substr(s, i - 1, 1) : ""
      if (before ~ /[0-9]/) return ""
      return substr(s, 1, i - 1) to substr(s, i + 4)
    }

    # Drop the first unary operator of the given character
    function drop_unary(s, ch,    i, n, c, after, before) {
      n = length(s)
      for (i = 1; i <= n; i++) {
        c = substr(s, i, 1)
        if (c != ch) continue
        after = substr(s, i + 1, 1)
        before = (i > 1) ? substr(s, i - 1, 1) : ""
        if (ch == "!" && after == "=") continue
        if (ch == "~" && (after ~ /[&|^]/ || before == "^")) continue
        return substr(s, 1, i - 1) substr(s, i + 1)
      }
      return ""
    }

    # Move the first single index up by one
    function index_up(s,    inner) {
      if (!match(s, /\[[^\]:\[]*\]/)) return ""
      inner = substr(s, RSTART + 1, RLENGTH - 2)
      if (inner ~ /^[ ]*$/) return ""
      return substr(s, 1, RSTART) inner " + 1" substr(s, RSTART + RLENGTH - 1)
    }

    # Sort a target name into control or data
    function kind_of(name,    parts, n, k, p, control) {
      n = split(tolower(name), parts, "_")
      control = 0
      for (k = 1; k <= n; k++) {
        p = parts[k]
        if (p ~ /^(data|wdata|rdata|addr|tag|line|idx|index|ppn|pte|vpn|gpa|pa|va|payload|field|beat0|beat1|word)$/) return "data"
        if (p ~ /^(valid|ready|state|st|en|enable|wen|grant|ack|busy|full|empty|stall|done|fire|advance|accept|push|pop|hit|miss|hold|alloc|finish|install|kill|killed|inv|poison|retry|replay|idle|any|match|count|cnt|ptr|mask|sel|fault|err|bad|start|last|wake|v|wait|req|lock|flush|free|status|beyond|pending|pend|busy|go|stop|issue|nxt|next)$/) control = 1
      }
      return control ? "control" : "data"
    }

    function emit(op, new_code) {
      if (new_code == "" || new_code == code) return
      print FILENAME, FNR, "op", op, trim(new_code comment)
      ops++
    }

    FNR == 1 {
      in_header = 0
      reset_depth = 0
      last_kind = "data"
      visits[FILENAME]++
    }

    # Count each text on the first pass, so that only unique lines are drawn
    visits[FILENAME] == 1 {
      count_text[FILENAME, trim($0)]++
      next
    }

    {
      line = $0
      t = trim(line)
      if (t == "" || index(line, "\t") > 0) next

      # Split off a trailing comment
      comment = ""
      ci = index(t, "//")
      if (ci > 0) {
        comment = " " substr(t, ci)
        code = trim(substr(t, 1, ci - 1))
      } else {
        code = t
      }
      if (code == "") next

      # Track the reset branch by its begin and end words
      words = code
      gsub(/[^A-Za-z0-9_]+/, " ", words)
      n_words = split(words, word, " ")
      opened = 0
      closed = 0
      for (k = 1; k <= n_words; k++) {
        if (word[k] == "begin") opened++
        if (word[k] == "end") closed++
      }
      if (reset_depth > 0) {
        reset_depth -= closed
        if (reset_depth > 0) reset_depth += opened
        else reset_depth = 0
      }
      if (code ~ /^if *\( *! *[A-Za-z_]*rst_n *\) *begin/) reset_depth = 1

      # Skip the module header port list
      if (code ~ /^module /) { in_header = 1; next }
      if (in_header) { if (code ~ /\);$/) in_header = 0; next }

      # Skip comments, directives, declarations and structure
      if (code ~ /^(\/\*|\*|`)/) next
      if (code ~ /^(module|endmodule|input|output|inout|wire|reg|logic|integer|genvar|parameter|localparam|function|endfunction|task|endtask|generate|endgenerate|endcase|always|initial|for|begin|end|else|default:? *begin)( |;|$|\(|@)/) {
        if (code ~ /^(end )?else if/) {
        } else {
          next
        }
      }
      if (code ~ /^(end|begin|else|end else|end else begin|else begin|\)|\);|\) *;)$/) next
      if (code ~ /^\./ || code ~ /\($/ || code ~ /^\) [A-Za-z_][A-Za-z0-9_]* \($/ || code ~ /^#\(/) next
      if (code ~ /^(\$|assert|assume|cover)/) next

      # Sort the line into control or data
      if (code ~ /^((end )?else )?if *\(/ || code ~ /^(case|casez|casex|unique case) *\(/) {
        kind = "control"
      } else if (code ~ /^[A-Z0-9][A-Za-z0-9_'\'', ]*:/ || code ~ /^default *:/) {
        kind = "control"
      } else if (code ~ /^assign /) {
        target = code
        sub(/^assign +/, "", target)
        sub(/[^A-Za-z0-9_].*$/, "", target)
        kind = kind_of(target)
      } else if (code ~ /^[A-Za-z_][A-Za-z0-9_]*(\[[^ ]*\])* *(<=|=) /) {
        target = code
        sub(/[^A-Za-z0-9_].*$/, "", target)
        kind = kind_of(target)
      } else {
        kind = last_kind
      }
      last_kind = kind

      # Skip the reset values of data registers, which nothing relies on
      if (reset_depth > 0 && kind == "data" && code !~ /^if/) next

      # Only lines that are unique in their file can be found again
      if (count_text[FILENAME, t] != 1) next

      ops = 0
      emit("eq", swap(code, " == ", " != "))
      emit("ne", swap(code, " != ", " == "))
      emit("and", swap(code, " && ", " || "))
      emit("or", swap(code, " || ", " && "))
      emit("lt", swap(code, " < ", " <= "))
      emit("gt", swap(code, " > ", " >= "))
      emit("ge", swap(code, " >= ", " > "))
      emit("le", relational_le(code))
      emit("plus1", step(code, "+"))
      emit("minus1", step(code, "-"))
      emit("one", flip_bit(code, "1'\''b1", "1'\''b0"))
      emit("zero", flip_bit(code, "1'\''b0", "1'\''b1"))
      emit("bnot", drop_unary(code, "~"))
      emit("lnot", drop_unary(code, "!"))
      emit("bor", swap(code, " | ", " & "))
      emit("band", swap(code, " & ", " | "))
      emit("bxor", swap(code, " ^ ", " | "))
      emit("shl", swap(code, " << ", " >> "))
      emit("shr", swap(code, " >> ", " << "))
      emit("index", index_up(code))
      if (ops > 0) print FILENAME, FNR, "site", kind, t
    }
  ' "$@"
}

# Read the lines already in the table
existing=$work/existing
: >"$existing"
next_id=1
if [ -s "$table" ]; then
  awk -F'\t' '!/^#/ && $1 != "id" && NF >= 7 { print $2 "\t" $3 }' "$table" >"$existing"
  last=$(awk -F'\t' '!/^#/ && $1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
  next_id=$((last + 1))
  echo "draw: $(wc -l <"$existing") rows already in $table, new ids start at $next_id"
fi

# List every candidate line and its faults
echo "draw: reading ${#files[@]} RTL files"
args=()
for f in "${files[@]}"; do
  args+=("$f" "$f")
done
list_sites "${args[@]}" >"$work/all"
awk -F'\t' '$3 == "site"' "$work/all" | sort -t$'\t' -k1,1 -k2,2n >"$work/sites"
awk -F'\t' '$3 == "op"' "$work/all" >"$work/ops"

# Drop lines that an earlier draw took
awk -F'\t' -v OFS='\t' 'FILENAME == ARGV[1] { taken[$1 "\t" $2] = 1; next } !(($1 "\t" $5) in taken)' \
  "$existing" "$work/sites" >"$work/free"
echo "draw: $(awk -F'\t' '$4 == "control"' "$work/free" | wc -l) control and $(awk -F'\t' '$4 == "data"' "$work/free" | wc -l) data lines take a fault"

# Draw half from control lines and half from data lines
half=$((count / 2))
awk -F'\t' '$4 == "control"' "$work/free" | shuf -n "$half" --random-source=<(stream "$seed/control") >"$work/drawn"
awk -F'\t' '$4 == "data"' "$work/free" | shuf -n "$((count - half))" --random-source=<(stream "$seed/data") >>"$work/drawn"
sort -t$'\t' -k1,1 -k2,2n "$work/drawn" -o "$work/drawn"
if [ "$(wc -l <"$work/drawn")" -ne "$count" ]; then
  echo "draw: only $(wc -l <"$work/drawn") lines could be drawn, $count wanted"
  exit 1
fi

# Start a new table with its header
if [ ! -s "$table" ]; then
  mkdir -p "$(dirname "$table")"
  {
    echo "# Mutation table of Alberta-PTW."
    echo "# Every row is a deliberate test bug. dv/mutants/run.sh applies it to a copy of"
    echo "# the repository under build/mutants/, never to the product, and the named test"
    echo "# must fail on it. old is the line's text without its indentation, and it must"
    echo "# match exactly one line of the file. status is active, waived with a reason, or"
    echo "# equivalent with the proof that shows it. Rows drawn by dv/mutants/draw.sh."
    printf 'id\tfile\told\tnew\tkind\ttest\tstatus\n'
  } >"$table"
fi

# Pick each fault and write the rows
id=$next_id
while IFS=$'\t' read -r file lineno _ kind text; do
  pick=$(awk -F'\t' -v f="$file" -v n="$lineno" '$1 == f && $2 == n { print $4 "\t" $5 }' "$work/ops" |
    shuf -n 1 --random-source=<(stream "$seed/$file/$text"))
  op=${pick%%$'\t'*}
  new=${pick#*$'\t'}
  unit=$(test_of "$file")
  row_id=$(printf 'm%02d' "$id")
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$row_id" "$file" "$text" "$new" "$kind" "$unit" active >>"$table"
  printf 'draw: %s %-7s %-6s %s:%s (%s)\n' "$row_id" "$kind" "$op" "$file" "$lineno" "$unit"
  [ "$unit" = "-" ] && echo "draw: $row_id no unit test reads $file"
  id=$((id + 1))
done <"$work/drawn"

echo "draw: $count rows added to $table"
