#!/usr/bin/env bash
# Release cases that run longer than CI allows, side by side
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
build=${BUILD:-build}/long
jobs=${LONG_JOBS:-${CI_JOBS:-$(nproc)}}
mkdir -p "$build/logs"
start=$(date +%s)

# Each line: test, run arguments
cases="top:boc_mem_r32|
top_terr:boc_mem_r32|
top:boc_ca_r32|
top_terr:boc_ca_r32|
top:sec_boc25_long|
top_terr:sec_boc25_long|
top:e2e_ca|
top_terr:e2e_ca|
top:boc_mem_r8|
top_terr:boc_mem_r8|
top:boc_ca_r8|
top:boc_ca_r32_short|
top:obs_irq_drop|
facq:target_200|+trials=200
facq:boc_4092|+boc_trials=100
facq:boc_target_200|+trials=200
top:boc_rate_pos_long|
top:boc_rate_neg_long|
top_terr:boc_rate_pos_long|
top_terr:boc_rate_neg_long|
top:track_cn0_35|
top:track_boc_lock|
top:track_lock_r8|
top:track_commit_len|
top:track_code_wrap|
top:track_lock_latch|
top_terr:track_lock_r8|
top:e2e_ho_edge|
top:late|
top:repeat|
top:e2e_ca_noise|
top_terr:e2e_ca_noise|
top:e2e_ca_edge|
top_terr:acq_r8|
top:obs_ca_r32|
top_terr:boc_rate_neg|
top_terr:sec_boc3|
sync:lowcn0_long|"

# Build each testbench once
echo "== test-long: build"
for unit in top top_terr facq sync; do
  BUILD=$build BUILD_ONLY=1 scripts/run_tests.sh "$unit" > "$build/logs/build_$unit.log" 2>&1 &
done
wait
for unit in top top_terr facq sync; do
  grep -q "^PASS $unit: built" "$build/logs/build_$unit.log" || { echo "FAIL test-long: build of $unit"; exit 1; }
done

# Run the cases, longest first
echo "== test-long: run $(echo "$cases" | wc -l) cases, $jobs at a time"
echo "$cases" | xargs -P "$jobs" -d '\n' -I{} bash -c \
  'line="{}"; test=${line%%|*}; run_args=${line#*|}; name=$(echo "$test" | tr ":" "_");
   BUILD='"$build"' SKIP_BUILD=1 RUN_TIMEOUT=${RUN_TIMEOUT:-30000} RUN_ARGS="$run_args" \
     scripts/run_tests.sh "$test" > '"$build"'/logs/$name.log 2>&1; echo "ran $test (exit $?)"'

# Model targets at full size
echo "== test-long: models-full"
make -s models-full > "$build/logs/models_full.log" 2>&1
models_rc=$?

fail=0
for line in $(echo "$cases" | cut -d'|' -f1); do
  name=$(echo "$line" | tr ":" "_")
  echo "---- $line"
  grep -E "^(PASS|FAIL|MEASURE|KNOWN|MISS)" "$build/logs/$name.log"
  grep -q "^PASS $line\$" "$build/logs/$name.log" || fail=1
done
echo "---- models-full"
grep -E "^(PASS|FAIL|MEASURE|KNOWN|MISS)" "$build/logs/models_full.log" | tail -40
[ $models_rc -eq 0 ] || fail=1
echo "test-long wall time $(( $(date +%s) - start )) s"
[ $fail -eq 0 ] && echo "PASS test-long" || echo "FAIL test-long"
exit $fail
