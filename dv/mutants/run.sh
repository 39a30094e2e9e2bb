#!/usr/bin/env bash
# Planted-fault run

set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
out=build/mutants
jobs=${JOBS:-$(nproc)}

# Take --prove to prove the surviving rows marked equivalent, and the ids of the rows to run
prove=0
[ "${1:-}" = --prove ] && prove=1 && shift
rm -rf "$out"
mkdir -p "$out"
begin=$SECONDS

# Keep the rows named on the command line, or every row
awk -F'\t' -v want=" $* " '!/^#/ && $1 != "id" && NF && (want == "  " || index(want, " " $1 " "))' "$table" >"$out/rows"
echo "mutants: $(wc -l <"$out/rows") rows of $table, $jobs at a time"

# Copy the parts of the repository that a test reads
copy() {
  mkdir -p "$1" && cp -r rtl dv sw tools Makefile "$1/"
}

# Lines by which a test reports a failure
failure='^(\[[0-9]+\] )?(FAIL|ERROR)|^TEST FAILED|^FATAL'

# Run a unit test, or top:NAME at the top level, in a copy under a limit of CPU seconds, with its
# output in a log. Stop it at the first failure that it reports, because a test of a broken design
# can go on reporting until the limit.
run_test() {
  local target="unit UNIT=$2" pid
  [ "${2#top:}" != "$2" ] && target="top TEST=${2#top:}"
  (cd "$1" && ulimit -t "$3" && exec timeout -k 10 $(($3 * 10)) make -s $target SEED=1 </dev/null) >"$4" 2>&1 &
  pid=$!
  while kill -0 "$pid" 2>/dev/null; do
    if grep -m1 -qE "$failure" "$4" 2>/dev/null; then
      kill -TERM "$pid" 2>/dev/null
      echo "mutants: stopped at the first failure" >>"$4"
      break
    fi
    sleep 1
  done
  wait "$pid"
}

# Give the CPU seconds of the children in the output of times, rounded up
cpu() {
  awk 'END { split($1 " " $2, t, /[ms]+/); printf "%d", t[1] * 60 + t[2] + t[3] * 60 + t[4] + 1 }' "$1"
}

# Wait for a free job slot
slot() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
}

# Measure the CPU time of each test on the unmodified design
copy "$out/unmodified" || exit 1
for test in $(cut -f6 "$out/rows" | sort -u); do
  slot
  (run_test "$out/unmodified" "$test" 3600 "$out/unmodified/${test#top:}.log" && times >"$out/base.${test#top:}") &
done
wait

# Apply, build and test one row, and leave the verdict in its folder
mutate() {
  local id=$1 file=$2 old=$3 new=$4 test=$5 limit=$6 dir=$out/$1 found module status list=dv/unit/$5/files.f
  [ "${test#top:}" != "$test" ] && list=rtl/alb.f
  copy "$dir" || { echo "cannot run: cannot copy the repository" >"$dir/verdict" && return; }
  grep -qxF "$file" "$list" || { echo "cannot run: $test does not read $file" >"$dir/verdict" && return; }
  found=$(old=$old new=$new awk '
    { t = $0; sub(/^[ \t]+/, "", t); sub(/[ \t]+$/, "", t) }
    t == ENVIRON["old"] { n++; at = FNR; match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["new"] }
    { print > (FILENAME ".mutant") }
    END { print n + 0, at }' "$dir/$file" 2>/dev/null)
  [ "${found% *}" = 1 ] || { echo "cannot run: old text matches ${found% *} lines of $file" >"$dir/verdict" && return; }
  mv "$dir/$file.mutant" "$dir/$file"
  echo "$file:${found#* }" >"$dir/where"
  module=$(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' "$dir/$file" | head -1)
  if ! (cd "$dir" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style -Irtl/include \
    $(grep -E '^rtl/.*\.v$' "$list") --top-module "$module") >"$dir/build.log" 2>&1; then
    echo "cannot run: does not build (log $dir/build.log)" >"$dir/verdict"
    return
  fi
  run_test "$dir" "$test" "$limit" "$dir/test.log"
  status=$?
  if [ "$status" = 0 ]; then
    echo "survived" >"$dir/verdict"
  elif grep -m1 -qE "$failure" "$dir/test.log"; then
    echo "killed" >"$dir/verdict"
  elif [ "$status" = 124 ] || [ "$status" = 137 ] || grep -qE 'Error 1[35][27]$|\] Killed$' "$dir/test.log"; then
    echo "survived: limit of $limit s CPU, no kill" >"$dir/verdict"
  else
    echo "killed" >"$dir/verdict"
  fi
}

# Prove a mutant equal to the unmodified module. Asynchronous resets are made
# synchronous so that reset values are compared, and only the SBY strategy is
# used, because the SAT strategy passed sequential partitions that differ.
prove_equal() {
  local file=$1 gold gate side dir module
  gold=$(cd "$out/unmodified" && pwd)
  gate=$(cd "$2" && pwd)
  module=$(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' "$gate/$file" | head -1)
  mkdir -p "$gate/eqy"
  for side in gold gate; do
    dir=${!side}
    printf '[%s]\nread_verilog -sv -I%s/rtl/include %s\nprep -top %s\nasync2sync\n\n' "$side" "$dir" \
      "$(sed "s|^|$dir/|" "$dir/rtl/alb.f" | tr '\n' ' ')" "$module"
  done >"$gate/eqy/equal.eqy"
  printf '[strategy sby]\nuse sby\ndepth 20\nengine smtbmc bitwuzla\n' >>"$gate/eqy/equal.eqy"
  (cd "$gate/eqy" && timeout -k 10 7200 eqy -j "$(nproc)" -f equal.eqy </dev/null)
}

# Start the rows of the longest tests first, each with three times its test's CPU time and 60 s
while IFS=$'\t' read -r id _ _ _ _ test _; do
  if [ -s "$out/base.${test#top:}" ]; then
    echo "$(cpu "$out/base.${test#top:}") $id"
  else
    mkdir -p "$out/$id" && echo "cannot run: $test does not pass on the unmodified design" >"$out/$id/verdict"
  fi
done <"$out/rows" | sort -rn >"$out/order"
while read -r base id; do
  IFS=$'\t' read -r _ file old new _ test _ < <(awk -F'\t' -v id="$id" '$1 == id' "$out/rows")
  slot
  mutate "$id" "$file" "$old" "$new" "$test" $((base * 3 + 60)) &
done <"$out/order"
wait

# Report in table order and judge each survivor by its status
killed=0 survived=0 waived=0 equal=0 unrun=0
while IFS=$'\t' read -r id file old new kind test status; do
  verdict=$(cat "$out/$id/verdict" 2>/dev/null || echo "cannot run: no verdict")
  where=$(cat "$out/$id/where" 2>/dev/null || echo "$file")
  note=$(grep -E '^[A-Za-z0-9_]+: [0-9]+ checks passed|^TEST (PASSED|FAILED)|^FAIL ' "$out/$id/test.log" 2>/dev/null | tail -1)
  case "$verdict:$status" in
    killed:*) killed=$((killed + 1)) word=killed note=$(grep -m1 -E "$failure" "$out/$id/test.log" | cut -c1-120) ;;
    cannot*) unrun=$((unrun + 1)) word="CANNOT RUN" note=${verdict#cannot run: } ;;
    survived*:waived*) waived=$((waived + 1)) word=waived note=${status#waived: } ;;
    survived*:equivalent*)
      word=equivalent note="survives, proof not run (make mutants-equal)"
      if [ "$prove" = 1 ] && prove_equal "$file" "$out/$id" >"$out/$id/equal.log" 2>&1; then
        note="proved, log $out/$id/equal.log"
      elif [ "$prove" = 1 ]; then
        word=SURVIVED note="equivalence not proved, log $out/$id/equal.log"
      fi
      [ "$word" = SURVIVED ] && survived=$((survived + 1)) || equal=$((equal + 1))
      ;;
    *) survived=$((survived + 1)) word=SURVIVED note="${verdict#survived: } $note" ;;
  esac
  printf '%s  %-10s  %-12s %-7s %s  %s\n' "$id" "$word" "$test" "$kind" "$where" "$note"
done <"$out/rows"

# Fail on a survivor, a row that cannot run, or more than two waivers
waivers=$(awk -F'\t' '$7 ~ /^waived/' "$table" | wc -l)
[ "$waivers" -le 2 ] || echo "mutants: $waivers rows are waived, at most 2 may be"
echo "mutants: $killed killed, $survived survived, $waived waived, $equal equivalent, $unrun cannot run ($((SECONDS - begin)) s)"
[ "$survived" = 0 ] && [ "$unrun" = 0 ] && [ "$waivers" -le 2 ]
