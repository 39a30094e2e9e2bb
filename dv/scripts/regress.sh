#!/usr/bin/env bash
# Unit and top-level regression

set -u
cd "$(dirname "$0")/../.."
mkdir -p build/logs
pass=0
fail=0
known=0
failed=()
known_list=()

# Run one test and count it
run_one() {
  local name=$1 expect=$2
  shift 2
  local log=build/logs/${name//[^A-Za-z0-9_.-]/_}.log
  local start=$SECONDS
  if "$@" >"$log" 2>&1; then
    if [ "$expect" = known ]; then
      echo "PASS  $name ($((SECONDS - start)) s, listed as a known issue but passed)"
    else
      echo "PASS  $name ($((SECONDS - start)) s)"
    fi
    pass=$((pass + 1))
  elif [ "$expect" = known ]; then
    echo "KNOWN $name ($((SECONDS - start)) s, known issue, log $log)"
    known=$((known + 1))
    known_list+=("$name")
  else
    echo "FAIL  $name ($((SECONDS - start)) s, log $log)"
    tail -5 "$log" | sed 's/^/      /'
    fail=$((fail + 1))
    failed+=("$name")
  fi
}

# Check the reference model on its own
echo "== reference model self-test"
run_one model_selftest pass bash -c "mkdir -p build/model && gcc -O2 -Wall -Wextra -Idv/model -o build/model/test_model dv/model/test_model.c dv/model/alb_model.c && build/model/test_model"

# Run every unit test
echo "== unit tests"
for dir in dv/unit/*/; do
  unit=$(basename "$dir")
  run_one "unit_$unit" pass make -s unit UNIT="$unit" SEED=1
done

# Run every top-level test of the lists
echo "== top-level tests"
while read -r test seed rest; do
  case "$test" in '' | '#'*) continue ;; esac
  expect=pass
  args=""
  for word in $rest; do
    if [ "$word" = expect-fail ] || [ "$word" = known ]; then
      expect=known
    else
      args="$args $word"
    fi
  done
  name="top_${test}_s${seed}$(echo "$args" | tr -d ' +' | tr '=' '_')"
  if [ "$test" = random_init ]; then
    run_one "$name" "$expect" make -s top-random TEST="$test" SEED="$seed" ARGS="$args"
  else
    run_one "$name" "$expect" make -s top TEST="$test" SEED="$seed" ARGS="$args"
  fi
done < <(cat dv/tests/cases/top_*.txt)

echo
[ ${#failed[@]} -gt 0 ] && echo "failed: ${failed[*]}"
[ ${#known_list[@]} -gt 0 ] && echo "$known listed known issues failed as expected: ${known_list[*]}"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
