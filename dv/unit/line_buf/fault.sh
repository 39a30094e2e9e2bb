#!/usr/bin/env bash
# Line-buffer fault run
#
# Every row of the fault table is a deliberate test bug. This script applies one row to a copy of
# the repository under build/lb_fault/NAME and runs the line buffer's unit test there, so the
# product's rtl/ is never changed. The unit test must fail on every row.
#
# Usage: dv/unit/line_buf/fault.sh NAME [SIM] [SEED], where FAULTS names another table and an
# empty SIM takes the make default

set -u
cd "$(dirname "$0")/../../.."
[ $# -ge 1 ] || { echo "usage: $0 NAME [SIM] [SEED]" >&2; exit 2; }
name=$1 sim=${2:-} seed=${3:-1}
table=${FAULTS:-dv/unit/line_buf/faults.tsv}
dir=build/lb_fault/$name

# Look the fault up
row=$(awk -F'\t' -v n="$name" '!/^#/ && $1 == n' "$table")
[ -n "$row" ] || { echo "$name: cannot run, no such row in $table"; exit 2; }
IFS=$'\t' read -r _ file old new _ <<<"$row"

# Copy the parts of the repository that the unit test reads
rm -rf "$dir"
mkdir -p "$dir"
cp -r rtl dv sw tools Makefile "$dir/"

# Replace the one line whose trimmed text is the old text
found=$(old=$old new=$new awk '
  { t = $0; sub(/^[ \t]+/, "", t); sub(/[ \t]+$/, "", t) }
  t == ENVIRON["old"] { n++; match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["new"] }
  { print > (FILENAME ".fault") }
  END { print n + 0 }' "$dir/$file")
if [ "$found" != 1 ]; then
  echo "$name: cannot run, the old text matches $found lines of $file"
  exit 2
fi
mv "$dir/$file.fault" "$dir/$file"
echo "$name: $file changed"
diff "$file" "$dir/$file" | sed 's/^/  /'

# Run the unit test in the copy and report the verdict
echo "$name: running the unit test (${sim:-default simulator}, seed $seed)"
timeout -k 10 900 make -s -C "$dir" unit UNIT=line_buf ${sim:+SIM=$sim} SEED="$seed" \
  >"$dir/test.log" 2>&1 </dev/null
rc=$?
if [ $rc -eq 0 ]; then
  echo "$name: survived"
  exit 1
elif grep -q 'FAIL:\|checks passed, [1-9][0-9]* failed\|Assertion failed' "$dir/test.log"; then
  grep -m 3 'FAIL:\|Assertion failed' "$dir/test.log" | sed 's/^/  /'
  echo "$name: killed"
else
  tail -n 5 "$dir/test.log" | sed 's/^/  /'
  echo "$name: cannot run, the unit test gave no verdict (exit $rc)"
  exit 2
fi
