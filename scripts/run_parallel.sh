#!/usr/bin/env bash
# Build every testbench once, then run all tests side by side
set -u
cd "$(dirname "$0")/.."
jobs=${TEST_JOBS:-4}
build_jobs=${BUILD_JOBS:-$jobs}
build=${BUILD:-build}
export BUILD=$build
mkdir -p "$build/logs"
units=()
for test in "$@"; do
  unit=${test%%:*}
  case " ${units[*]} " in *" $unit "*) ;; *) units+=("$unit") ;; esac
done

# Build phase
printf '%s\n' "${units[@]}" | xargs -P "$build_jobs" -I{} bash -c \
  'BUILD_ONLY=1 scripts/run_tests.sh {} > "'"$build"'/logs/build_{}.log" 2>&1; echo "built {} (exit $?)"'

# Run phase
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c \
  'name=$(echo {} | tr ":" "_"); SKIP_BUILD=1 scripts/run_tests.sh {} > "'"$build"'/logs/$name.log" 2>&1; echo "ran {} (exit $?)"'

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
