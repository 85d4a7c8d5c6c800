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

echo "== ci: lint, elab, header, tests with coverage, formal, models and mutants side by side"
scripts/lint.sh > "$logs/lint.log" 2>&1 &
lint_pid=$!
scripts/elab.sh > "$logs/elab.log" 2>&1 &
elab_pid=$!
python3 scripts/check_header.py --build "$build/ci_header" > "$logs/header.log" 2>&1 &
header_pid=$!
BUILD_JOBS=${BUILD_JOBS:-5} TEST_JOBS=${TEST_JOBS:-8} BUILD=$build/ci_test scripts/coverage_parallel.sh $TESTS > "$logs/test.log" 2>&1 &
test_pid=$!
BUILD=$build/ci_formal scripts/formal.sh > "$logs/formal.log" 2>&1 &
formal_pid=$!
make -s models > "$logs/models.log" 2>&1 &
models_pid=$!
MUTANT_JOBS=2 MUTANT_UNITS="$MUTANT_UNITS" BUILD=$build/ci_mutants scripts/mutants.sh > "$logs/mutants.log" 2>&1 &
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
wait $models_pid; models_rc=$?
wait $mutants_pid; mutants_rc=$?

for part in test formal models mutants; do
  echo "---- $part"
  grep -E "^(PASS|FAIL|MEASURE|KNOWN|MISS|NOT RUN)|SURVIVED|killed" "$logs/$part.log" | tail -200
done
echo "---- summary"
echo "lint rc=$lint_rc elab rc=$elab_rc header rc=$header_rc test rc=$test_rc formal rc=$formal_rc models rc=$models_rc mutants rc=$mutants_rc"
echo "ci wall time $(( $(date +%s) - start )) s"
[ $lint_rc -eq 0 ] && [ $elab_rc -eq 0 ] && [ $header_rc -eq 0 ] && [ $test_rc -eq 0 ] && [ $formal_rc -eq 0 ] \
  && [ $models_rc -eq 0 ] && [ $mutants_rc -eq 0 ]
