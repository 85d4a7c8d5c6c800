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
# Keep two mutants side by side on two cores, each builds with four compile jobs
mutant_jobs=$(( half > 2 ? half : 2 ))
export CI_JOBS=$jobs

# Start one part in the background, its log and CPU seconds (from times) go to build/ci
start_part() {
  local name=$1
  shift
  ( "$@"
    status=$?
    times > "$logs/$name.times"
    exit $status ) > "$logs/$name.log" 2>&1 &
}

# Sum the user and system seconds of a part, from both lines of its times output
cpu_of() {
  awk '{ for (i = 1; i <= 2; i++) { split($i, part, "m"); sub("s", "", part[2]); total += part[1] * 60 + part[2] } }
       END { if (NR == 2) printf "%.0f", total; else printf "?" }' "$logs/$1.times" 2> /dev/null || printf "?"
}

# Run the mutants, which are many short jobs, below the tests, proofs and models, so that they take the
# cores the tests leave idle and fill the end of the run. The proofs keep normal priority because their
# limits are wall-clock limits.
echo "== ci: lint, elab, header, tests with coverage, formal, models and mutants side by side, $jobs jobs"
start_part lint scripts/lint.sh
lint_pid=$!
start_part elab scripts/elab.sh
elab_pid=$!
start_part header python3 scripts/check_header.py
header_pid=$!
start_part test env BUILD_JOBS="${BUILD_JOBS:-$half}" TEST_JOBS="${TEST_JOBS:-$jobs}" BUILD="$build/ci_test" \
  scripts/coverage.sh $TESTS
test_pid=$!
start_part formal env FORMAL_JOBS="${FORMAL_JOBS:-$jobs}" BUILD="$build/ci_formal" scripts/formal.sh
formal_pid=$!
start_part models make -s models
models_pid=$!
start_part mutants env MUTANT_JOBS="${MUTANT_JOBS:-$mutant_jobs}" MUTANT_UNITS="$MUTANT_UNITS" BUILD="$build/ci_mutants" \
  nice -n 10 scripts/mutants.sh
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
wait $models_pid; models_rc=$?
echo "---- models done ($(( $(date +%s) - start )) s)"
wait $formal_pid; formal_rc=$?
echo "---- formal done ($(( $(date +%s) - start )) s)"
wait $test_pid; test_rc=$?
echo "---- tests done ($(( $(date +%s) - start )) s)"
wait $mutants_pid; mutants_rc=$?
echo "---- mutants done ($(( $(date +%s) - start )) s)"

for part in test formal models mutants; do
  echo "---- $part"
  grep -E "^(PASS|FAIL|MEASURE|KNOWN|MISS|NOT RUN)|SURVIVED|killed" "$logs/$part.log" | tail -200
done
echo "---- summary"
echo "lint rc=$lint_rc elab rc=$elab_rc header rc=$header_rc test rc=$test_rc formal rc=$formal_rc models rc=$models_rc mutants rc=$mutants_rc"
echo "ci wall time $(( $(date +%s) - start )) s on $jobs jobs"

# Split the CPU seconds of the tests into builds, simulation, vectors and the rest (coverage merge, scripts)
test_cpu=$(cpu_of test)
test_builds=$(sed -n 's/^MEASURE tests_build_cpu_s //p' "$logs/test.log")
test_runs=$(sed -n 's/^MEASURE tests_run_cpu_s //p' "$logs/test.log")
test_vectors=$(sed -n 's/^MEASURE tests_vectors_cpu_s //p' "$logs/test.log")
test_other="?"
[ -n "$test_builds" ] && [ -n "$test_runs" ] && [ -n "$test_vectors" ] && [ "$test_cpu" != "?" ] &&
  test_other=$(( test_cpu - test_builds - test_runs - test_vectors ))
echo "MEASURE ci_part_cpu_s test_builds ${test_builds:-?} test_runs ${test_runs:-?} test_vectors ${test_vectors:-?}" \
  "test_other $test_other formal $(cpu_of formal) models $(cpu_of models) mutants $(cpu_of mutants)" \
  "lint $(cpu_of lint) elab $(cpu_of elab) header $(cpu_of header)"

# CPU seconds of everything that ran (this shell's waited children), and the load at the end
times > "$logs/times.txt"
tail -1 "$logs/times.txt" | awk '{ split($1, u, /[ms]/); split($2, s, /[ms]/); printf "MEASURE ci_cpu_s %.0f\n", u[1] * 60 + u[2] + s[1] * 60 + s[2] }'
echo "MEASURE load_average $(cut -d' ' -f1-3 /proc/loadavg)"
[ $lint_rc -eq 0 ] && [ $elab_rc -eq 0 ] && [ $header_rc -eq 0 ] && [ $test_rc -eq 0 ] && [ $formal_rc -eq 0 ] \
  && [ $models_rc -eq 0 ] && [ $mutants_rc -eq 0 ]
