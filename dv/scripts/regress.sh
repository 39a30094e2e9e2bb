#!/usr/bin/env bash
# Unit and top-level regression, and with --coverage the coverage of the same runs in Verilator

set -u
cd "$(dirname "$0")/../.."
jobs=${JOBS:-$(nproc)}
mode=test
[ "${1:-}" = --coverage ] && mode=coverage
[ "${1:-}" = --long ] && mode=long
[ "${1:-}" = --reduced ] && mode=reduced
results=build/results/$mode
covdata=build/cov/data
[ "$mode" = long ] && covdata=build/cov/data_long
logs=build/logs
cases=(dv/tests/cases/top_*.txt)
vl_top=build/vl/top/sim
sizes=()

# Build at the reduced parameter set of the layout in a folder of its own, with logs apart
if [ "$mode" = reduced ]; then
  covdata=build/cov/data_reduced
  logs=build/logs/reduced
  cases=(dv/tests/cases/reduced.txt)
  vl_top=build/reduced/vl/top/sim
  sizes=(BUILD=build/reduced SIM_DEFINES=ALB_LAYOUT_REDUCED)
fi
stamp=$covdata/complete
only=${ONLY:-}
run_times=dv/scripts/run_times.txt
[ -f "$run_times" ] || run_times=/dev/null
rm -rf "$results"
mkdir -p "$logs" "$results"
order=()
queue=()
begin_all=$SECONDS

# Run one job in the background, once a slot is free, and leave its outcome, wall and CPU seconds
start_one() {
  local name=$1 expect=$2
  shift 2
  order+=("$name")
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  (
    begin=$SECONDS
    if "$@" >"$logs/$name.log" 2>&1; then
      outcome=pass
    else
      outcome=fail
    fi
    times >"$results/$name.times"
    cpu=$(awk 'END { split($1 " " $2, t, /[ms]+/); printf "%.1f", t[1] * 60 + t[2] + t[3] * 60 + t[4] }' "$results/$name.times")
    echo "$outcome $expect $((SECONDS - begin)) $cpu" >"$results/$name"
  ) &
  last_pid=$!
}

# Queue a job as NAME EXPECT COMMAND..., unless ONLY is set and the name does not match it
add() {
  [ -n "$only" ] && ! [[ $1 =~ $only ]] && return 1
  queue+=("$(printf '%q ' "$@")")
}

# Start the queued jobs, the longest first by the CPU time of the job, or else of the same run in
# the other simulator, in dv/scripts/run_times.txt, and jobs that it does not list before them
start_queue() {
  local line
  [ ${#queue[@]} -eq 0 ] && return
  while read -r _ line; do
    eval "start_one $line"
  done < <(printf '%s\n' "${queue[@]}" |
    awk 'FILENAME == ARGV[1] { cpu[$1] = $2; next }
      { other = $1; sub(/^vl_/, "x_", other); sub(/^sim_/, "vl_", other); sub(/^x_/, "sim_", other) }
      { print ($1 in cpu ? cpu[$1] : other in cpu ? cpu[other] : 1e9), $0 }' "$run_times" - | sort -grs -k1,1)
  queue=()
}

# Report every job in start order, count the outcomes and sum the CPU time of each kind of job
report() {
  local name outcome expect took cpu kind
  for name in "${order[@]}"; do
    if [ ! -s "$results/$name" ]; then
      echo "FAIL  $name (no result)"
      fail=$((fail + 1))
      failed+=("$name")
      continue
    fi
    read -r outcome expect took cpu <"$results/$name"
    case "$name" in
      vl_build) kind=vl_build ;;
      vl_build_*) kind=vl_build_unit ;;
      sim_unit_* | vl_unit_*) kind=${name%%_unit_*}_unit ;;
      sim_* | vl_*) kind=${name%%_*}_top ;;
      *) kind=other ;;
    esac
    cpu_of[$kind]=$(awk -v a="${cpu_of[$kind]:-0}" -v b="$cpu" 'BEGIN { print a + b }')
    count_of[$kind]=$((${count_of[$kind]:-0} + 1))
    if [ "$outcome" = pass ] && [ "$expect" = known ]; then
      echo "PASS  $name ($took s, $cpu s CPU, listed as a known issue but passed)"
      pass=$((pass + 1))
    elif [ "$outcome" = pass ]; then
      echo "PASS  $name ($took s, $cpu s CPU)"
      pass=$((pass + 1))
    elif [ "$expect" = known ]; then
      echo "KNOWN $name ($took s, $cpu s CPU, known issue, log $logs/$name.log)"
      known=$((known + 1))
      known_list+=("$name")
    else
      echo "FAIL  $name ($took s, $cpu s CPU, log $logs/$name.log)"
      tail -5 "$logs/$name.log" | sed 's/^/      /'
      fail=$((fail + 1))
      failed+=("$name")
    fi
    echo "$name $cpu" >>"$logs/run_times_$mode.txt"
  done
  order=()
}

# Queue every run of the top-level lists in one simulator, the runs marked long only in the long
# mode and the others only outside it. Verilator runs leave coverage data.
add_top() {
  local sim=$1 test seed rest word expect args name long
  while read -r test seed rest; do
    case "$test" in '' | '#'*) continue ;; esac
    expect=pass
    args=""
    long=test
    for word in $rest; do
      if [ "$word" = expect-fail ] || [ "$word" = known ]; then
        expect=known
      elif [ "$word" = long ]; then
        long=long
      else
        args="$args $word"
      fi
    done
    if [ "$mode" = long ]; then
      [ "$long" = long ] || continue
    else
      [ "$long" = test ] || continue
    fi
    name="${sim}_${test}_s${seed}$(echo "$args" | tr -d ' +' | tr '=' '_')"
    name=${name//[^A-Za-z0-9_.-]/_}
    target=top
    [ "$sim" = vl ] && target=top-run
    [ "$test" = random_init ] && target=top-random
    if [ "$sim" = vl ]; then
      add "$name" "$expect" make -s "$target" SIM=verilator TEST="$test" SEED="$seed" ARGS="$args" COV_FILE="$covdata/$name.dat" "${sizes[@]}" &&
        top_runs+=("$name")
    else
      add "$name" "$expect" make -s "$target" TEST="$test" SEED="$seed" ARGS="$args" "${sizes[@]}"
    fi
  done < <(cat "${cases[@]}")
}

# Queue every unit test in Verilator with coverage
add_units_vl() {
  local dir unit
  for dir in dv/unit/*/; do
    unit=$(basename "$dir")
    add "vl_unit_$unit" pass make -s unit-cov UNIT="$unit" SEED=1 COV_FILE="$covdata/unit_$unit.dat" &&
      units+=("unit_$unit")
  done
}

# Queue the Verilator top-level runs once the build is done, or fail them when it failed
add_top_vl() {
  wait "$build_pid"
  if [ -x "$vl_top" ] && grep -q '^pass' "$results/vl_build"; then
    add_top vl
  else
    echo "FAIL  Verilator top-level build failed, no Verilator top-level run (log $logs/vl_build.log)"
    fail=$((fail + 1))
    failed+=(vl_top)
  fi
}

# Close with the failed and known runs, the CPU time of each kind of job and the counts
summary() {
  local kind
  echo
  for kind in $(printf '%s\n' "${!cpu_of[@]}" | sort); do
    printf 'cpu: %-10s %4d jobs %8.0f s\n' "$kind" "${count_of[$kind]}" "${cpu_of[$kind]}"
  done
  echo "wall: $((SECONDS - begin_all)) s with $jobs jobs at a time"
  [ ${#failed[@]} -gt 0 ] && echo "failed: ${failed[*]}"
  [ ${#known_list[@]} -gt 0 ] && echo "$known listed known issues failed as expected: ${known_list[*]}"
  echo "$pass passed, $fail failed"
}

pass=0
fail=0
known=0
failed=()
known_list=()
units=()
top_runs=()
declare -A cpu_of count_of
: >"$logs/run_times_$mode.txt"

# Coverage: take the data of make test when it is complete and newer than every build and list
if [ "$mode" = coverage ]; then
  echo "== Verilator builds of the top-level and unit testbenches"
  start_one vl_build pass make -s top-build
  build_pid=$last_pid
  for dir in dv/unit/*/; do
    start_one "vl_build_$(basename "$dir")" pass make -s unit-cov-build UNIT="$(basename "$dir")"
  done
  wait
  report
  add_units_vl
  add_top vl >/dev/null
  if [ -f "$stamp" ] && [ -z "$(find build/vl/top/sim build/cov/unit_*/sim dv/tests/cases -newer "$stamp")" ]; then
    echo "== data of the ${#top_runs[@]} top-level and ${#units[@]} unit runs in Verilator of make test"
    queue=()
  else
    echo "== every unit and top-level run in Verilator with coverage ($jobs at a time)"
    rm -rf "$covdata"
    mkdir -p "$covdata"
    start_queue
    wait
    report
  fi
  for name in "${units[@]}" "${top_runs[@]}"; do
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

rm -rf "$covdata"
mkdir -p "$covdata"

# Run the unit tests of the walk cache and the walk engine and the top-level runs of the reduced
# list in both simulators at the reduced parameter set
if [ "$mode" = reduced ]; then
  echo "== Verilator build of the top-level testbench at the reduced size"
  start_one vl_build pass make -s top-build "${sizes[@]}"
  build_pid=$last_pid
  echo "== unit tests in both simulators and top-level runs in the simulator at the reduced size ($jobs at a time)"
  for unit in walk_cache walk_engine; do
    add "sim_unit_$unit" pass make -s unit UNIT="$unit" SEED=1 "${sizes[@]}" || true
    add "vl_unit_$unit" pass make -s unit SIM=verilator UNIT="$unit" SEED=1 "${sizes[@]}" || true
  done
  add_top sim
  start_queue
  echo "== top-level runs in Verilator at the reduced size"
  add_top_vl
  start_queue
  wait
  report
  summary
  [ "$fail" -eq 0 ]
  exit
fi

# Start the Verilator top-level build first, because the Verilator top-level runs wait for it
echo "== Verilator build of the top-level testbench"
start_one vl_build pass make -s top-build
build_pid=$last_pid

# Write the cross-check table image before any top-level run reads it
echo "== cross-check table image"
start_one xcheck_image pass make -s xcheck-image
wait "$last_pid"

# Run only the long top-level runs in the long mode
if [ "$mode" = long ]; then
  echo "== long top-level runs in the simulator ($jobs at a time)"
  add_top sim
  start_queue
  echo "== long top-level runs in Verilator"
  add_top_vl
  start_queue
  wait
  report
  summary
  [ "$fail" -eq 0 ]
  exit
fi

# Run the model self-test, every unit test in both simulators and every top-level run in the simulator
echo "== model self-test, unit tests and top-level runs in the simulator, unit tests in Verilator ($jobs at a time)"
add model_selftest pass bash -c "mkdir -p build/model && gcc -O2 -Wall -Wextra -Idv/model -o build/model/test_model dv/model/test_model.c dv/model/alb_model.c && build/model/test_model"
for dir in dv/unit/*/; do
  add "sim_unit_$(basename "$dir")" pass make -s unit UNIT="$(basename "$dir")" SEED=1 || true
done
add_units_vl
add_top sim
start_queue

# Run every top-level test in Verilator once the build is done
echo "== top-level runs in Verilator"
top_runs=()
add_top_vl
start_queue
wait
report

# Mark the coverage data complete when every run passed
[ "$fail" -eq 0 ] && [ -z "$only" ] && touch "$stamp"
summary
[ "$fail" -eq 0 ]
