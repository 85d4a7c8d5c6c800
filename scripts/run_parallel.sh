#!/usr/bin/env bash
# Build every testbench once and run each test as soon as its testbench is built
set -u
cd "$(dirname "$0")/.."
jobs=${TEST_JOBS:-4}
build_jobs=${BUILD_JOBS:-$jobs}
build=${BUILD:-build}
export BUILD=$build
mkdir -p "$build/logs"
rm -f "$build"/logs/build_*.done
units=()
for test in "$@"; do
  unit=${test%%:*}
  case " ${units[*]} " in *" $unit "*) ;; *) units+=("$unit") ;; esac
done

# Build in the background, each build leaves a done marker
printf '%s\n' "${units[@]}" | xargs -P "$build_jobs" -I{} bash -c \
  'BUILD_ONLY=1 scripts/run_tests.sh {} > "'"$build"'/logs/build_{}.log" 2>&1; echo "built {} (exit $?)";
   touch "'"$build"'/logs/build_{}.done"' &
builder=$!

# Run the tests in list order, each waits for the build of its testbench
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c \
  'test={}; unit=${test%%:*}; name=$(echo "$test" | tr ":" "_"); log="'"$build"'/logs/$name.log";
   while [ ! -f "'"$build"'/logs/build_$unit.done" ]; do sleep 5; done;
   if grep -q "^PASS $unit: built" "'"$build"'/logs/build_$unit.log"; then
     SKIP_BUILD=1 scripts/run_tests.sh "$test" > "$log" 2>&1; echo "ran $test (exit $?)";
   else
     echo "FAIL $test: no build of $unit" > "$log"; echo "skipped $test, no build of $unit";
   fi'
wait $builder

fail=0
for unit in "${units[@]}"; do
  if ! grep -q "^PASS $unit: built" "$build/logs/build_$unit.log"; then
    echo "FAIL $unit: build"
    grep -E "^FAIL|%Error" "$build/logs/build_$unit.log" | head -10
    fail=1
  fi
done
for test in "$@"; do
  name=$(echo "$test" | tr ":" "_")
  echo "---- $test"
  grep -E "^(PASS|FAIL|MEASURE|KNOWN|MISS)" "$build/logs/$name.log"
  if ! grep -q "^PASS $test\$" "$build/logs/$name.log"; then
    fail=1
  fi
done
[ $fail -eq 0 ] && echo "PASS all tests" || echo "FAIL some tests"
exit $fail
