#!/usr/bin/env bash
# Unit and top-level regression, and with --coverage the same runs in Verilator with coverage

set -u
cd "$(dirname "$0")/../.."
jobs=${JOBS:-$(nproc)}
mode=test
[ "${1:-}" = --coverage ] && mode=coverage
results=build/results
covdata=build/cov/$mode
[ "$mode" = coverage ] && results=build/cov/results
rm -rf "$results" "$covdata"
mkdir -p build/logs "$results" "$covdata"
order=()

# Run one test in the background and leave its outcome in the results folder
start_one() {
  local name=$1 expect=$2
  shift 2
  order+=("$name")
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  (
    log=build/logs/$name.log
    begin=$SECONDS
    if "$@" >"$log" 2>&1; then
      outcome=pass
    else
      outcome=fail
    fi
    echo "$outcome $expect $((SECONDS - begin))" >"$results/$name"
  ) &
}

# Report every test in start order and count the outcomes
report() {
  local name outcome expect took
  for name in "${order[@]}"; do
    if [ ! -s "$results/$name" ]; then
      echo "FAIL  $name (no result)"
      fail=$((fail + 1))
      failed+=("$name")
      continue
    fi
    read -r outcome expect took <"$results/$name"
    if [ "$outcome" = pass ] && [ "$expect" = known ]; then
      echo "PASS  $name ($took s, listed as a known issue but passed)"
      pass=$((pass + 1))
    elif [ "$outcome" = pass ]; then
      echo "PASS  $name ($took s)"
      pass=$((pass + 1))
    elif [ "$expect" = known ]; then
      echo "KNOWN $name ($took s, known issue, log build/logs/$name.log)"
      known=$((known + 1))
      known_list+=("$name")
    else
      echo "FAIL  $name ($took s, log build/logs/$name.log)"
      tail -5 "build/logs/$name.log" | sed 's/^/      /'
      fail=$((fail + 1))
      failed+=("$name")
    fi
  done
  order=()
}

# Start every run of the top-level lists in one simulator; Verilator runs leave coverage data.
# The simulator "names" only lists the names of the Verilator runs.
start_top() {
  local sim=$1 prefix=$1 test seed rest word expect args name
  [ "$sim" = names ] && prefix=vl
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
    name="${prefix}_${test}_s${seed}$(echo "$args" | tr -d ' +' | tr '=' '_')"
    name=${name//[^A-Za-z0-9_.-]/_}
    if [ "$sim" = names ]; then
      top_runs+=("$name")
      continue
    fi
    if [ "$sim" = vl ] && [ "$test" = random_init ]; then
      start_one "$name" "$expect" make -s top-random SIM=verilator TEST="$test" SEED="$seed" ARGS="$args" COV_FILE="$covdata/$name.dat"
    elif [ "$sim" = vl ]; then
      start_one "$name" "$expect" make -s top-run TEST="$test" SEED="$seed" ARGS="$args" COV_FILE="$covdata/$name.dat"
    elif [ "$test" = random_init ]; then
      start_one "$name" "$expect" make -s top-random TEST="$test" SEED="$seed" ARGS="$args"
    else
      start_one "$name" "$expect" make -s top TEST="$test" SEED="$seed" ARGS="$args"
    fi
  done < <(cat dv/tests/cases/top_*.txt)
}

pass=0
fail=0
known=0
failed=()
known_list=()
covered=()
top_runs=()

# Run every top-level test in Verilator
run_top_vl() {
  echo "== top-level tests in Verilator ($jobs at a time)"
  if [ -x build/vl/top/sim ]; then
    start_top vl
    wait
    report
  else
    echo "FAIL  Verilator top-level build missing, no Verilator run"
    fail=$((fail + 1))
    failed+=(vl_top)
  fi
}

# Close with the failed and known runs and the counts
summary() {
  echo
  [ ${#failed[@]} -gt 0 ] && echo "failed: ${failed[*]}"
  [ ${#known_list[@]} -gt 0 ] && echo "$known listed known issues failed as expected: ${known_list[*]}"
  echo "$pass passed, $fail failed"
}

# Coverage: every unit test and every top-level run in Verilator, then the report
if [ "$mode" = coverage ]; then
  echo "== Verilator build of the top-level testbench with coverage"
  start_one vl_build pass make -s top-build
  build_pid=$!

  # Build one unit at a time beside the top-level build, which takes every core, and more once it is done
  echo "== unit tests in Verilator with coverage"
  all_jobs=$jobs
  for dir in dv/unit/*/; do
    unit=$(basename "$dir")
    if kill -0 "$build_pid" 2>/dev/null; then
      jobs=2
    else
      jobs=$(((all_jobs + 1) / 2))
    fi
    start_one "vl_unit_$unit" pass make -s unit-cov UNIT="$unit" SEED=1 COV_FILE="$covdata/unit_$unit.dat"
    covered+=("unit_$unit")
  done
  wait
  jobs=$all_jobs
  report

  # Take the data of the Verilator runs of make test when this build made them from these lists
  stamp=build/cov/test/complete
  if [ -f "$stamp" ] && [ "$stamp" -nt build/vl/top/sim ] && [ -z "$(find dv/tests/cases -newer "$stamp")" ]; then
    echo "== top-level tests: data of the $(ls build/cov/test/*.dat | wc -l) Verilator runs of make test, made by this build"
    cp build/cov/test/*.dat "$covdata"/
  else
    run_top_vl
  fi
  start_top names
  covered+=("${top_runs[@]}")
  # Fail a run that left no coverage data
  for name in "${covered[@]}"; do
    if [ ! -s "$covdata/$name.dat" ]; then
      echo "FAIL  $name left no coverage data"
      fail=$((fail + 1))
      failed+=("$name")
    fi
  done
  summary
  echo
  echo "== coverage of rtl/"
  python3 dv/scripts/coverage_report.py --data "$covdata" --out build/cov
  cov_status=$?
  [ "$fail" -eq 0 ] && [ "$cov_status" -eq 0 ]
  exit
fi

# Write the cross-check table image before any top-level run reads it
echo "== cross-check table image"
start_one xcheck_image pass make -s xcheck-image
wait $!

# Check the reference model on its own
echo "== reference model self-test"
start_one model_selftest pass bash -c "mkdir -p build/model && gcc -O2 -Wall -Wextra -Idv/model -o build/model/test_model dv/model/test_model.c dv/model/alb_model.c && build/model/test_model"

# Build the Verilator testbench while the simulator runs the unit tests
echo "== Verilator build of the top-level testbench"
start_one vl_build pass make -s top-build

# Run every unit test
echo "== unit tests"
for dir in dv/unit/*/; do
  unit=$(basename "$dir")
  start_one "unit_$unit" pass make -s unit UNIT="$unit" SEED=1
done

# Run every top-level test in the simulator
echo "== top-level tests in the simulator ($jobs at a time)"
start_top sim
wait
report

# Run every top-level test in Verilator, and mark the coverage data complete when all passed
run_top_vl
[ "$fail" -eq 0 ] && touch "$covdata/complete"
summary
[ "$fail" -eq 0 ]
