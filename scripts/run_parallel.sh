#!/usr/bin/env bash
# Build every testbench once and run each test as soon as its testbench is built
set -u
cd "$(dirname "$0")/.."
# Size the jobs from the machine: tests on every core, builds on half of them
jobs=${TEST_JOBS:-${CI_JOBS:-$(nproc)}}
build_jobs=${BUILD_JOBS:-$(( jobs / 2 > 0 ? jobs / 2 : 1 ))}
export VERILATOR_JOBS=${VERILATOR_JOBS:-$jobs}
build=${BUILD:-build}
export BUILD=$build
mkdir -p "$build/logs"
rm -f "$build"/logs/build_*.done
units=()
for test in "$@"; do
  unit=${test%%:*}
  case " ${units[*]} " in *" $unit "*) ;; *) units+=("$unit") ;; esac
done

# Tell the top-level testbenches (top, top_terr, top+points) from the unit ones
is_top() {
  case "$1" in top | top_* | top+*) return 0 ;; esac
  return 1
}

# Build the top level first, its builds and longest cases make the critical path
build_order=()
for unit in "${units[@]}"; do
  is_top "$unit" && build_order+=("$unit")
done
for unit in "${units[@]}"; do
  is_top "$unit" || build_order+=("$unit")
done

# Run the unit tests as soon as they are built, then the top-level cases longest first
run_order=()
for test in "$@"; do
  is_top "${test%%:*}" || run_order+=("$test")
done
for test in "$@"; do
  is_top "${test%%:*}" && run_order+=("$test")
done
echo "== run_parallel: ${#build_order[@]} builds, $build_jobs at a time with $VERILATOR_JOBS compile jobs each," \
  "${#run_order[@]} tests, $jobs at a time"

# Build in the background, each build leaves a done marker
printf '%s\n' "${build_order[@]}" | xargs -P "$build_jobs" -I{} bash -c \
  'BUILD_ONLY=1 scripts/run_tests.sh {} > "'"$build"'/logs/build_{}.log" 2>&1; echo "built {} (exit $?)";
   touch "'"$build"'/logs/build_{}.done"' &
builder=$!

# Run the first test in the list whose testbench is built, so that no slot waits on a build while a
# built testbench has tests left
run_one() {
  local test=$1 unit=${1%%:*} name log
  name=$(echo "$test" | tr ":" "_")
  log=$build/logs/$name.log
  if grep -q "^PASS $unit: built" "$build/logs/build_$unit.log"; then
    SKIP_BUILD=1 scripts/run_tests.sh "$test" > "$log" 2>&1
    echo "ran $test (exit $?)"
  else
    echo "FAIL $test: no build of $unit" > "$log"
    echo "skipped $test, no build of $unit"
  fi
}
pending=("${run_order[@]}")
runners=()
while [ ${#pending[@]} -gt 0 ]; do
  running=0
  for pid in "${runners[@]}"; do
    kill -0 "$pid" 2> /dev/null && running=$((running + 1))
  done
  next=""
  if [ "$running" -lt "$jobs" ]; then
    for index in "${!pending[@]}"; do
      if [ -f "$build/logs/build_${pending[$index]%%:*}.done" ]; then
        next=$index
        break
      fi
    done
  fi
  if [ -n "$next" ]; then
    run_one "${pending[$next]}" &
    runners+=($!)
    unset "pending[$next]"
  else
    sleep 1
  fi
done
wait

fail=0
build_cpu=0
for unit in "${units[@]}"; do
  if ! grep -q "^PASS $unit: built" "$build/logs/build_$unit.log"; then
    echo "FAIL $unit: build"
    grep -E "^FAIL|%Error" "$build/logs/build_$unit.log" | head -10
    fail=1
  fi
  cpu=$(sed -n 's/^MEASURE build_cpu_s //p' "$build/logs/build_$unit.log")
  echo "MEASURE build_cpu_s $unit ${cpu:-?}"
  build_cpu=$(( build_cpu + ${cpu:-0} ))
done
run_cpu=0
vectors_cpu=0
for test in "$@"; do
  name=$(echo "$test" | tr ":" "_")
  echo "---- $test"
  grep -E "^(PASS|FAIL|MEASURE|KNOWN|MISS)" "$build/logs/$name.log"
  cpu=$(sed -n 's/^MEASURE run_cpu_s //p' "$build/logs/$name.log")
  run_cpu=$(( run_cpu + ${cpu:-0} ))
  cpu=$(sed -n 's/^MEASURE vectors_cpu_s //p' "$build/logs/$name.log")
  vectors_cpu=$(( vectors_cpu + ${cpu:-0} ))
  if ! grep -q "^PASS $test\$" "$build/logs/$name.log"; then
    fail=1
  fi
done
echo "MEASURE tests_build_cpu_s $build_cpu"
echo "MEASURE tests_run_cpu_s $run_cpu"
echo "MEASURE tests_vectors_cpu_s $vectors_cpu"
[ $fail -eq 0 ] && echo "PASS all tests" || echo "FAIL some tests"
exit $fail
