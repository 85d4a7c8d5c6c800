#!/usr/bin/env bash
# Run the tests side by side with coverage and report RTL line and branch coverage
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
COVERAGE=1 BUILD=$build scripts/run_parallel.sh "$@"
status=$?
mapfile -t data < <(find "$build" -name coverage.dat)
if [ ${#data[@]} -eq 0 ]; then
  echo "FAIL coverage: no coverage data"
  exit 1
fi
verilator_coverage --write-info "$build/merged.info" "${data[@]}" > /dev/null
python3 scripts/coverage_report.py "$build/merged.info" "${data[@]}" || status=1
exit $status
