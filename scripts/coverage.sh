#!/usr/bin/env bash
# Line and branch coverage of the RTL over the tests
set -u
cd "$(dirname "$0")/.."
out=${BUILD:-build}/coverage
rm -rf "$out"
mkdir -p "$out"

# Run the tests side by side with coverage
COVERAGE=1 BUILD=$out scripts/run_parallel.sh "$@"
status=$?

# Merge the counts and report them against the limits
mapfile -t data < <(find "$out" -name coverage.dat)
if [ ${#data[@]} -eq 0 ]; then
  echo "FAIL coverage: no coverage data"
  exit 1
fi
verilator_coverage --write-info "$out/merged.info" "${data[@]}" > /dev/null
python3 scripts/coverage_report.py "$out/merged.info" "${data[@]}" || status=1
exit $status
