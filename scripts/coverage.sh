#!/usr/bin/env bash
# Run the tests with coverage and report line and branch coverage of the RTL
set -u
cd "$(dirname "$0")/.."
out=${BUILD:-build}/coverage
rm -rf "$out"
mkdir -p "$out"
COVERAGE=1 BUILD=$out scripts/run_tests.sh "$@"
status=$?
mapfile -t data < <(find "$out" -name coverage.dat)
if [ ${#data[@]} -eq 0 ]; then
  echo "FAIL coverage: no coverage data"
  exit 1
fi
verilator_coverage --write-info "$out/merged.info" "${data[@]}" > /dev/null
python3 scripts/coverage_report.py "$out/merged.info" "${data[@]}"
exit $status
