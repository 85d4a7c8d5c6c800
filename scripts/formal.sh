#!/usr/bin/env bash
# Run the SymbiYosys proofs side by side
#
# Each .sby file or task states its limit with the sby timeout option. The
# outer timeout, 60 s later, only guards against a hung sby.
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
root=$PWD
out=${BUILD:-build}/formal
case "$out" in
  /*) ;;
  *) out=$root/$out ;;
esac
mkdir -p "$out"
jobs=${FORMAL_JOBS:-$(nproc)}
case "$jobs" in
  '' | *[!0-9]* | 0)
    echo "FAIL formal: FORMAL_JOBS must be a positive number, not '$jobs'"
    exit 1
    ;;
esac

# Read the time limit of a task, or of the whole file
limit_of() {
  local sby_file=$1 task=$2 limit=""
  [ "$task" = "-" ] ||
    limit=$(sed -n "s/^$task:[[:space:]]*timeout[[:space:]]\+\([0-9]\+\)[[:space:]]*$/\1/p" "$sby_file" | head -1)
  [ -n "$limit" ] ||
    limit=$(sed -n 's/^timeout[[:space:]]\+\([0-9]\+\)[[:space:]]*$/\1/p' "$sby_file" | head -1)
  echo "$limit"
}

# List one job per file and default task
job_list=()
for sby_file in dv/formal/*/*.sby; do
  [ -f "$sby_file" ] || continue
  if ! tasks=$(cd "$(dirname "$sby_file")" && sby --dumpdefaults "$(basename "$sby_file")"); then
    echo "FAIL formal: cannot list the tasks of $sby_file"
    exit 1
  fi
  for task in ${tasks:--}; do
    limit=$(limit_of "$sby_file" "$task")
    if [ -z "$limit" ]; then
      echo "FAIL formal: $sby_file ${task#-} states no timeout option"
      exit 1
    fi
    job_list+=("$sby_file|$task|$limit")
  done
done
if [ ${#job_list[@]} -eq 0 ]; then
  echo "FAIL formal: no proofs found"
  exit 1
fi

# Start the jobs with the longest limits first
mapfile -t job_list < <(printf '%s\n' "${job_list[@]}" | sort -t '|' -k 3,3nr -k 1,1 -k 2,2)

# Run one proof and leave its verdict in a .result file
run_one() {
  local sby_file=$1 task=$2 limit=$3
  local name dir log start stop status
  name=$(basename "$(dirname "$sby_file")")_$(basename "$sby_file" .sby)
  [ "$task" = "-" ] || name=${name}_$task
  dir=$out/$name
  log=$out/$name.log
  rm -f "$out/$name.result"
  start=$(date +%s)
  if [ "$task" = "-" ]; then
    (cd "$(dirname "$sby_file")" && timeout $((limit + 60)) sby -f -d "$dir" "$(basename "$sby_file")") > "$log" 2>&1
  else
    (cd "$(dirname "$sby_file")" && timeout $((limit + 60)) sby -f -d "$dir" "$(basename "$sby_file")" "$task") > "$log" 2>&1
  fi
  status=$?
  stop=$(date +%s)
  # Take the CPU time of the finished sby and its solvers from the shell
  local cpu
  times > "$out/$name.times"
  cpu=$(tail -1 "$out/$name.times" | awk '{
    total = 0
    for (i = 1; i <= 2; i++) {
      split($i, part, "m")
      sub("s", "", part[2])
      total += part[1] * 60 + part[2]
    }
    printf "%d", total + 0.5
  }')
  if [ $status -eq 0 ] && grep -q "DONE (PASS" "$log" && ! grep "DONE (" "$log" | grep -vq "DONE (PASS"; then
    echo "PASS $name wall $((stop - start)) s cpu $cpu s" > "$out/$name.result"
  else
    echo "FAIL $name wall $((stop - start)) s rc $status (see $log)" > "$out/$name.result"
  fi
  cat "$out/$name.result"
}

echo "== formal: ${#job_list[@]} proofs, $jobs at a time"
start_all=$(date +%s)
running=0
for entry in "${job_list[@]}"; do
  IFS='|' read -r sby_file task limit <<< "$entry"
  echo "== start $sby_file ${task#-} (limit $limit s)"
  run_one "$sby_file" "$task" "$limit" &
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# Collect the verdicts
fail=0
total_cpu=0
for entry in "${job_list[@]}"; do
  IFS='|' read -r sby_file task limit <<< "$entry"
  name=$(basename "$(dirname "$sby_file")")_$(basename "$sby_file" .sby)
  [ "$task" = "-" ] || name=${name}_$task
  if [ -f "$out/$name.result" ] && grep -q "^PASS" "$out/$name.result"; then
    cpu=$(sed -n 's/.* cpu \([0-9]\+\) s$/\1/p' "$out/$name.result")
    [ -n "$cpu" ] && total_cpu=$((total_cpu + cpu))
  else
    fail=1
    echo "FAIL $name"
    tail -5 "$out/$name.log" 2> /dev/null
  fi
done
echo "MEASURE formal_wall_s $(($(date +%s) - start_all))"
echo "MEASURE formal_cpu_s $total_cpu"
if [ $fail -ne 0 ]; then
  echo "FAIL formal"
else
  echo "PASS formal"
fi
exit $fail
