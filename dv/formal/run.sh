#!/usr/bin/env bash
# Formal proofs of the units

set -u
cd "$(dirname "$0")/../.."
jobs=${JOBS:-$(nproc)}
limit=${FORMAL_TIMEOUT:-300}
out=build/formal
export TMPDIR=/tmp
list=dv/formal/proofs.txt
mkdir -p "$out"

# Fail at once when a tool of the proofs is missing
for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2; do
  command -v "$tool" >/dev/null || { echo "formal: $tool not found"; exit 1; }
done
yosys -q -p 'help read_slang' >/dev/null 2>&1 || { echo "formal: yosys has no read_slang"; exit 1; }

# Read one option of a task from the options or engines section of its proof file
sby_option() {
  local file=$1 task=$2 section=$3 key=$4
  awk -v task="$task" -v section="[$section]" -v key="$key" '
    /^\[/ { in_section = ($0 == section); next }
    !in_section || NF == 0 { next }
    {
      line = $0
      if (match(line, /^[A-Za-z0-9_ ]+:/)) {
        n = split(substr(line, 1, RLENGTH - 1), names, " ")
        found = 0
        for (i = 1; i <= n; i++) if (names[i] == task) found = 1
        if (!found) next
        line = substr(line, RLENGTH + 1)
      }
      n = split(line, words, " ")
      if (key == "" ) { print line; exit }
      if (words[1] == key) value = words[2]
    }
    END { if (key != "") print value }' "dv/formal/$file"
}

# Describe the kind of proof of a task
proof_kind() {
  local file=$1 task=$2 mode depth engine
  mode=$(sby_option "$file" "$task" options mode)
  depth=$(sby_option "$file" "$task" options depth)
  engine=$(sby_option "$file" "$task" engines "" | awk '{ print $1, $2 }')
  case "$mode:$engine" in
    prove:abc\ pdr) echo "full proof by PDR" ;;
    prove:*) echo "full proof by k-induction, depth ${depth:-20}" ;;
    bmc:*) echo "bounded, depth ${depth:-20}" ;;
    *) echo "mode $mode" ;;
  esac
}

# Check that every task of every proof file is listed
tasks=()
files=()
known=()
while read -r task file flag; do
  case "$task" in '' | '#'*) continue ;; esac
  tasks+=("$task")
  files+=("$file")
  known+=("${flag:-}")
done <"$list"
unlisted=0
for file in dv/formal/*.sby; do
  for task in $(awk '/^\[/ { t = ($0 == "[tasks]"); next } t && NF { print $1 }' "$file"); do
    if ! printf '%s\n' "${tasks[@]}" | grep -qx "$task"; then
      echo "FAIL  $task ($(basename "$file") task not listed in $list)"
      unlisted=$((unlisted + 1))
    fi
  done
done

# Run every task, as many at once as there are jobs
echo "formal: ${#tasks[@]} property sets, $jobs at once, $limit s each at most"
for i in "${!tasks[@]}"; do
  task=${tasks[$i]}
  file=${files[$i]}
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  (
    rm -rf "${out:?}/$task"
    begin=$SECONDS
    timeout --kill-after=10 "$limit" sby -f "dv/formal/$file" -d "$out/$task" "$task" >"$out/$task.log" 2>&1
    echo "$? $((SECONDS - begin))" >"$out/$task.rc"
  ) &
done
wait

# Report one line per property set
pass=0
fail=0
known_fail=0
for i in "${!tasks[@]}"; do
  task=${tasks[$i]}
  kind=$(proof_kind "${files[$i]}" "$task")
  status=$(awk '{ print $1 }' "$out/$task/status" 2>/dev/null)
  read -r rc took <"$out/$task.rc" 2>/dev/null || { rc=none; took=0; }
  [ "$rc" = 124 ] || [ "$rc" = 137 ] && status=TIMEOUT
  detail="$kind, $took s"
  if [ "$status" != PASS ]; then
    detail="$detail, ${status:-no status}"
    where=$(grep -o 'failed assertion .*' "$out/$task.log" | head -1 | sed 's/failed assertion //')
    [ -n "$where" ] && detail="$detail: $where"
  fi
  if [ "$status" = PASS ] && [ -n "${known[$i]}" ]; then
    echo "PASS  $task ($detail, listed as a known issue but passed)"
    pass=$((pass + 1))
  elif [ "$status" = PASS ]; then
    echo "PASS  $task ($detail)"
    pass=$((pass + 1))
  elif [ "$status" = FAIL ] && [ -n "${known[$i]}" ]; then
    echo "KNOWN $task ($detail, known issue, log $out/$task.log)"
    known_fail=$((known_fail + 1))
  else
    echo "FAIL  $task ($detail, log $out/$task.log)"
    fail=$((fail + 1))
  fi
done
fail=$((fail + unlisted))

[ "$known_fail" -gt 0 ] && echo "formal: $known_fail known issues"
echo "formal: $pass passed, $fail failed"
[ "$fail" -eq 0 ]
