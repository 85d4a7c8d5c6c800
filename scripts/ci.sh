#!/usr/bin/env bash
# Everything that runs on every landing: checks run side by side, summaries at the end
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
build=${BUILD:-build}
logs=$build/ci
rm -rf "$logs"
mkdir -p "$logs"
start=$(date +%s)

# Size the jobs from the machine, CI_JOBS=2 measures a two-core one
jobs=${CI_JOBS:-$(nproc)}
case "$jobs" in
  '' | *[!0-9]* | 0) echo "FAIL ci: CI_JOBS must be a positive number, not '$jobs'"; exit 1 ;;
esac
half=$(( jobs / 2 > 0 ? jobs / 2 : 1 ))
quarter=$(( jobs / 4 > 0 ? jobs / 4 : 1 ))
export CI_JOBS=$jobs

echo "== ci: lint, elab, header, tests with coverage, formal, models and mutants side by side, $jobs jobs"
scripts/lint.sh > "$logs/lint.log" 2>&1 &
lint_pid=$!
scripts/elab.sh > "$logs/elab.log" 2>&1 &
elab_pid=$!
python3 scripts/check_header.py --build "$build/ci_header" > "$logs/header.log" 2>&1 &
header_pid=$!
BUILD_JOBS=${BUILD_JOBS:-$half} TEST_JOBS=${TEST_JOBS:-$jobs} BUILD=$build/ci_test scripts/coverage_parallel.sh $TESTS \
  > "$logs/test.log" 2>&1 &
test_pid=$!
FORMAL_JOBS=${FORMAL_JOBS:-$half} BUILD=$build/ci_formal scripts/formal.sh > "$logs/formal.log" 2>&1 &
formal_pid=$!
# Run the models and mutants at a lower priority, so that the critical path goes first
nice -n 5 make -s models > "$logs/models.log" 2>&1 &
models_pid=$!
MUTANT_JOBS=${MUTANT_JOBS:-$quarter} MUTANT_UNITS="$MUTANT_UNITS" BUILD=$build/ci_mutants \
  nice -n 5 scripts/mutants.sh > "$logs/mutants.log" 2>&1 &
mutants_pid=$!

wait $lint_pid; lint_rc=$?
echo "---- lint ($(( $(date +%s) - start )) s)"
tail -3 "$logs/lint.log"
wait $elab_pid; elab_rc=$?
echo "---- elab ($(( $(date +%s) - start )) s)"
tail -3 "$logs/elab.log"
wait $header_pid; header_rc=$?
echo "---- header ($(( $(date +%s) - start )) s)"
grep -E "^(PASS|FAIL|KNOWN)" "$logs/header.log" | tail -60
[ $header_rc -eq 0 ] || grep -q "^FAIL" "$logs/header.log" || tail -5 "$logs/header.log"
wait $test_pid; test_rc=$?
echo "---- tests done ($(( $(date +%s) - start )) s)"
wait $formal_pid; formal_rc=$?
echo "---- formal done ($(( $(date +%s) - start )) s)"
wait $models_pid; models_rc=$?
echo "---- models done ($(( $(date +%s) - start )) s)"
wait $mutants_pid; mutants_rc=$?
echo "---- mutants done ($(( $(date +%s) - start )) s)"

for part in test formal models mutants; do
  echo "---- $part"
  grep -E "^(PASS|FAIL|MEASURE|KNOWN|MISS|NOT RUN)|SURVIVED|killed" "$logs/$part.log" | tail -200
done
echo "---- summary"
echo "lint rc=$lint_rc elab rc=$elab_rc header rc=$header_rc test rc=$test_rc formal rc=$formal_rc models rc=$models_rc mutants rc=$mutants_rc"
echo "ci wall time $(( $(date +%s) - start )) s on $jobs jobs"
# CPU seconds of everything that ran (this shell's waited children), and the load at the end
times > "$logs/times.txt"
tail -1 "$logs/times.txt" | awk '{ split($1, u, /[ms]/); split($2, s, /[ms]/); printf "MEASURE ci_cpu_s %.0f\n", u[1] * 60 + u[2] + s[1] * 60 + s[2] }'
echo "MEASURE load_average $(cut -d' ' -f1-3 /proc/loadavg)"
[ $lint_rc -eq 0 ] && [ $elab_rc -eq 0 ] && [ $header_rc -eq 0 ] && [ $test_rc -eq 0 ] && [ $formal_rc -eq 0 ] \
  && [ $models_rc -eq 0 ] && [ $mutants_rc -eq 0 ]
