#!/usr/bin/env bash
# Simulated cycles per CPU second of a top-level case
# Usage: scripts/sim_rate.sh <build> <case> [first cycle] [last cycle]
# The case must have run once in <build> (scripts/run_tests.sh), so that its vectors exist.
set -u
cd "$(dirname "$0")/.."
build=$1
test_case=$2
first=${3:-500000}
last=${4:-1000000}
bin=$build/top/obj/Vtb_itz_gnss
vectors=$build/top/$test_case
if [ ! -x "$bin" ] || [ ! -d "$vectors" ]; then
  echo "FAIL sim_rate: no testbench $bin or no vectors in $vectors"
  exit 1
fi
if [ "$first" -lt 500000 ] || [ $((first % 500000)) -ne 0 ] || [ $((last % 500000)) -ne 0 ] || [ "$last" -le "$first" ]; then
  echo "FAIL sim_rate: cycles must be positive multiples of 500000, the progress interval of the testbench"
  exit 1
fi

# Copy the vectors, so that the case's own run folder stays as it is
run=$(mktemp -d "${TMPDIR:-/tmp}/sim_rate.XXXXXX")
cp "$vectors"/*.hex "$vectors"/*.apb "$vectors"/*.txt "$vectors"/*.json "$run"/ 2> /dev/null
echo "== sim_rate: $test_case in $build, cycles $first to $last"
"$bin" +vec_dir="$run" +verilator+rand+reset+2 +test="$test_case" > "$run/run.log" 2>&1 &
sim=$!
tick=$(getconf CLK_TCK)

# Read the simulator's CPU time from /proc when each progress line appears
cpu_ticks() { awk '{print $14 + $15}' "/proc/$sim/stat"; }
start=""
while kill -0 $sim 2> /dev/null; do
  if [ -z "$start" ] && grep -q "cycle $first," "$run/run.log"; then
    start=$(cpu_ticks)
    echo "cycle $first reached"
  fi
  if [ -n "$start" ] && grep -q "cycle $last," "$run/run.log"; then
    end=$(cpu_ticks)
    kill $sim 2> /dev/null
    wait $sim 2> /dev/null
    rm -rf "$run"
    awk -v c=$((last - first)) -v t=$((end - start)) -v hz="$tick" \
      'BEGIN {printf "MEASURE sim_cpu_s %.2f\nMEASURE sim_cycles_per_cpu_s %.0f\n", t / hz, c * hz / t}'
    exit 0
  fi
  sleep 0.2
done
echo "FAIL sim_rate: the run ended before cycle $last (see $run/run.log)"
exit 1
