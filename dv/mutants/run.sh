#!/usr/bin/env bash
# Mutation run

set -u
cd "$(dirname "$0")/../.."

usage() {
  cat <<'EOF'
Usage: bash dv/mutants/run.sh [--table FILE] [--limit SECONDS] [--prove] [ID...]

Each row of the table is applied to its own copy of the repository under
build/mutants/ID, and the row's test runs there: a unit test, or a top-level
test written top:NAME. A mutant is killed when
the test fails for any reason but a build error or the wall-clock limit, which
is three times the test's own time on the unmodified design plus 60 seconds
unless --limit is given. The run fails when a mutant that is not waived
survives, when a row cannot run, or when more than two rows are waived.

A row marked equivalent must still survive its test. Its equivalence proof
with eqy runs only with --prove (make mutants-equal), because a proof of a
whole unit takes tens of minutes. Without --prove the row is reported as
equivalent with its proof not run in that run.
EOF
}

table=dv/mutants/mutants.tsv
prove=0
unproved=0
limit=
build=build/mutants
only=()

# Read the options
while [ $# -gt 0 ]; do
  case "$1" in
    --table)
      table=$2
      shift 2
      ;;
    --limit)
      limit=$2
      shift 2
      ;;
    --prove)
      prove=1
      shift
      ;;
    -h | --help)
      usage
      exit 0
      ;;
    *)
      only+=("$1")
      shift
      ;;
  esac
done

if [ ! -s "$table" ]; then
  echo "mutants: table $table not found"
  exit 1
fi
mkdir -p "$build"
start_all=$SECONDS

# Copy the parts of the repository that a test reads
copy_repo() {
  local dest=$1 part
  rm -rf "$dest"
  mkdir -p "$dest"
  for part in rtl dv sw tools Makefile; do
    cp -r "$part" "$dest/" || return 1
  done
}

# Check that the module of a file elaborates with the RTL of a test's file list
build_check() {
  local dir=$1 test=$2 file=$3 module
  module=$(awk '/^module / { sub(/^module +/, ""); sub(/[^A-Za-z0-9_].*$/, ""); print; exit }' "$dir/$file")
  local list="dv/unit/$test/files.f"
  [ "${test#top:}" != "$test" ] && list=rtl/alb.f
  (cd "$dir" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style -Irtl/include \
    $(grep -E '^rtl/.*\.v$' "$list") --top-module "$module")
}

# Run a unit test under the time limit
run_test() {
  local dir=$1 test=$2 seconds=$3
  if [ "${test#top:}" != "$test" ]; then
    (cd "$dir" && timeout --kill-after=10 "$seconds" make -s top TEST="${test#top:}" SEED=1 </dev/null)
  else
    (cd "$dir" && timeout --kill-after=10 "$seconds" make -s unit UNIT="$test" SEED=1 </dev/null)
  fi
}

# Give the testbench's closing line, or the last line it printed
reason_of() {
  local log=$1 line
  line=$(grep -E '^[A-Za-z0-9_]+: [0-9]+ checks passed, [0-9]+ failed' "$log" | tail -1)
  [ -z "$line" ] && line=$(grep -v '^make' "$log" | grep -v '^ *$' | tail -1)
  echo "${line:0:120}"
}

# Apply a row to a file of the copy: replace the one line whose text matches
apply_row() {
  local file=$1 old=$2 new=$3
  local found
  found=$(awk -v old="$old" '
    { t = $0; sub(/^[ \t]+/, "", t); sub(/[ \t]+$/, "", t) }
    t == old { n++; at = FNR }
    END { print n + 0, at + 0 }
  ' "$file")
  if [ "${found%% *}" -ne 1 ]; then
    echo "$found"
    return 1
  fi
  awk -v old="$old" -v new="$new" '
    {
      t = $0
      sub(/^[ \t]+/, "", t)
      sub(/[ \t]+$/, "", t)
      if (t == old) {
        match($0, /^[ \t]*/)
        print substr($0, 1, RLENGTH) new
      } else {
        print
      }
    }
  ' "$file" >"$file.mutant" && mv "$file.mutant" "$file"
  echo "$found"
}

# Prove a mutant equal to the original module. Asynchronous resets are made
# synchronous so that reset values are compared, and only the SBY strategy is
# used, because the SAT strategy passed sequential partitions that differ.
prove_equal() {
  local dir=$1 file=$2 log=$3
  local module work=$dir/eqy gate_dir gold_dir
  gate_dir=$(cd "$dir" && pwd)
  gold_dir=$(cd "$build/unmodified" && pwd)
  module=$(awk '/^module / { sub(/^module +/, ""); sub(/[^A-Za-z0-9_].*$/, ""); print; exit }' "$file")
  rm -rf "$work"
  mkdir -p "$work"
  # Read every RTL file, so that the module's own submodules are found
  local gold_files gate_files
  gold_files=$(sed "s|^|$gold_dir/|" "$gold_dir/rtl/alb.f" | tr '\n' ' ')
  gate_files=$(sed "s|^|$gate_dir/|" "$gate_dir/rtl/alb.f" | tr '\n' ' ')
  cat >"$work/equal.eqy" <<EOF
[gold]
read_verilog -sv -I$gold_dir/rtl/include $gold_files
prep -top $module
async2sync

[gate]
read_verilog -sv -I$gate_dir/rtl/include $gate_files
prep -top $module
async2sync

[strategy sby]
use sby
depth 20
engine smtbmc bitwuzla
EOF
  (cd "$work" && timeout --kill-after=10 "${limit:-7200}" eqy -j "$(nproc)" -f equal.eqy </dev/null) >"$log" 2>&1
}

# Read the rows
rows=$build/rows.tsv
awk -F'\t' '!/^#/ && $1 != "id" && NF > 0' "$table" >"$rows"
if [ ${#only[@]} -gt 0 ]; then
  pattern=$(printf '%s\n' "${only[@]}")
  awk -F'\t' -v want="$pattern" 'BEGIN { n = split(want, w, "\n"); for (i = 1; i <= n; i++) keep[w[i]] = 1 } $1 in keep' \
    "$rows" >"$rows.only" && mv "$rows.only" "$rows"
fi
total=$(wc -l <"$rows")
echo "mutants: $total rows from $table"

# Hold the number of waived rows to the limit
waivers=$(awk -F'\t' '$7 ~ /^waived/' "$table" | wc -l)
broken=0
if [ "$waivers" -gt 2 ]; then
  echo "mutants: $waivers rows are waived, at most 2 may be"
  broken=1
fi

# Run each named test on the unmodified design first
declare -A base_ok base_limit
echo "mutants: checking the tests on the unmodified design"
if ! copy_repo "$build/unmodified"; then
  echo "mutants: cannot copy the repository to $build/unmodified"
  exit 1
fi
for test in $(cut -f6 "$rows" | sort -u); do
  [ "$test" = "-" ] && continue
  log=$build/unmodified/${test#top:}.log
  t0=$SECONDS
  if [ "${test#top:}" = "$test" ] && [ ! -f "dv/unit/$test/files.f" ]; then
    echo "  $test: no such unit test"
    base_ok[$test]=0
    continue
  fi
  if run_test "$build/unmodified" "$test" "${limit:-1800}" >"$log" 2>&1; then
    took=$((SECONDS - t0))
    base_ok[$test]=1
    base_limit[$test]=${limit:-$((took * 3 + 60))}
    echo "  $test: passes ($took s, limit per mutant ${base_limit[$test]} s)"
  else
    base_ok[$test]=0
    echo "  $test: FAILS unmodified, its rows do not count (log $log)"
  fi
done

killed=0
survived=0
waived=0
equal=0
unrun=0
survivors=()
problems=()

# Run each row on its own copy
while IFS=$'\t' read -r id file old new kind test status; do
  dir=$build/$id
  t0=$SECONDS
  where="$file"
  if [ -z "$id" ] || [ -z "$file" ] || [ -z "$old" ] || [ -z "$new" ] || [ -z "$test" ] || [ -z "$status" ]; then
    echo "$id  CANNOT RUN  row has empty fields"
    problems+=("$id: row has empty fields")
    unrun=$((unrun + 1))
    continue
  fi
  if [ "$test" = "-" ]; then
    echo "$id  SURVIVED    no test named  $where"
    survived=$((survived + 1))
    survivors+=("$id")
    continue
  fi
  if [ "${base_ok[$test]:-0}" != 1 ]; then
    echo "$id  CANNOT RUN  $test fails on the unmodified design  $where"
    problems+=("$id: $test fails on the unmodified design")
    unrun=$((unrun + 1))
    continue
  fi
  list="dv/unit/$test/files.f"
  [ "${test#top:}" != "$test" ] && list=rtl/alb.f
  if ! grep -qxF "$file" "$list"; then
    echo "$id  CANNOT RUN  $test does not read $file"
    problems+=("$id: $test does not read $file")
    unrun=$((unrun + 1))
    continue
  fi

  # Apply the fault to a fresh copy
  if ! copy_repo "$dir"; then
    echo "$id  CANNOT RUN  cannot copy the repository to $dir"
    problems+=("$id: cannot copy the repository")
    unrun=$((unrun + 1))
    continue
  fi
  if [ ! -f "$dir/$file" ]; then
    echo "$id  LINE GONE   $file no longer exists"
    problems+=("$id: line gone, $file no longer exists")
    unrun=$((unrun + 1))
    continue
  fi
  found=$(apply_row "$dir/$file" "$old" "$new")
  matches=${found%% *}
  if [ "$matches" = 0 ]; then
    echo "$id  LINE GONE   $where"
    problems+=("$id: line gone in $file")
    unrun=$((unrun + 1))
    continue
  elif [ "$matches" != 1 ]; then
    echo "$id  CANNOT RUN  old text matches $matches lines of $where"
    problems+=("$id: old text matches $matches lines of $file")
    unrun=$((unrun + 1))
    continue
  fi
  where="$file:${found##* }"

  # Refuse a mutant that does not build, once its file builds unmodified
  if ! build_check "$build/unmodified" "$test" "$file" >"$dir/build.unmodified.log" 2>&1; then
    echo "$id  CANNOT RUN  $file does not build unmodified (log $dir/build.unmodified.log)"
    problems+=("$id: $file does not build unmodified")
    unrun=$((unrun + 1))
    continue
  fi
  if ! build_check "$dir" "$test" "$file" >"$dir/build.log" 2>&1; then
    echo "$id  NO BUILD    $where (log $dir/build.log)"
    problems+=("$id: does not build")
    unrun=$((unrun + 1))
    continue
  fi

  # Run the test and judge the result
  run_test "$dir" "$test" "${base_limit[$test]}" >"$dir/test.log" 2>&1
  rc=$?
  took=$((SECONDS - t0))
  if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    verdict=survived
    note="time limit of ${base_limit[$test]} s, no kill"
  elif [ "$rc" -ne 0 ]; then
    verdict=killed
    note=$(reason_of "$dir/test.log")
  else
    verdict=survived
    note=$(reason_of "$dir/test.log")
  fi

  if [ "$verdict" = killed ]; then
    killed=$((killed + 1))
    printf '%s  killed      %-12s %-7s %s (%s s) %s\n' "$id" "$test" "$kind" "$where" "$took" "$note"
    continue
  fi
  case "$status" in
    waived*)
      waived=$((waived + 1))
      printf '%s  waived      %-12s %-7s %s (%s s) %s\n' "$id" "$test" "$kind" "$where" "$took" "${status#waived: }"
      ;;
    equivalent*)
      if [ "$prove" -eq 0 ]; then
        unproved=$((unproved + 1))
        printf '%s  equivalent  %-12s %-7s %s (%s s) survives, proof not run here (make mutants-equal)\n' "$id" "$test" "$kind" "$where" "$took"
      elif prove_equal "$dir" "$file" "$dir/equal.log"; then
        equal=$((equal + 1))
        printf '%s  equivalent  %-12s %-7s %s (%s s) proved, log %s\n' "$id" "$test" "$kind" "$where" "$((SECONDS - t0))" "$dir/equal.log"
      else
        survived=$((survived + 1))
        survivors+=("$id")
        printf '%s  SURVIVED    %-12s %-7s %s (%s s) equivalence not proved, log %s\n' "$id" "$test" "$kind" "$where" "$((SECONDS - t0))" "$dir/equal.log"
      fi
      ;;
    *)
      survived=$((survived + 1))
      survivors+=("$id")
      printf '%s  SURVIVED    %-12s %-7s %s (%s s) %s\n' "$id" "$test" "$kind" "$where" "$took" "$note"
      ;;
  esac
done <"$rows"

echo
[ ${#survivors[@]} -gt 0 ] && echo "survivors: ${survivors[*]}"
for problem in "${problems[@]}"; do
  echo "cannot run: $problem"
done
[ "$equal" -gt 0 ] && echo "$equal survivors proved equivalent"
[ "$unproved" -gt 0 ] && echo "$unproved survivors marked equivalent, proof not run here (make mutants-equal)"
echo "run time $((SECONDS - start_all)) s"
echo "mutants: $killed killed, $survived survived, $waived waived"
[ "$survived" -eq 0 ] && [ "$unrun" -eq 0 ] && [ "$broken" -eq 0 ]
