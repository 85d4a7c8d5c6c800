#!/usr/bin/env bash
# Build and run unit and top-level testbenches (name or name:case)
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
rtl_root=${RTL_ROOT:-rtl}
fail=0
declare -A built
# Lines by which the testbenches report a failed check (MISMATCH and ERROR lines, assertion and $fatal errors)
FIRST_FAIL_PATTERN=${FIRST_FAIL_PATTERN:-'^(MISMATCH|MODEL MISMATCH|ERROR)|^\[tb [^]]*\] ERROR|^%Error|TEST FAILED'}
for test in "$@"; do
  unit=${test%%:*}
  case_name=""
  [ "$unit" != "$test" ] && case_name=${test#*:}

  # A unit written as <unit>+points builds into its own folder and, with COVERAGE=1, counts the cover
  # points only. The line counters take about a third of a top-level run.
  variant=""
  case "$unit" in
    *+points) variant=points; unit=${unit%+points} ;;
  esac
  dir=dv/tb/$unit
  label=$test
  if [ ! -f "$dir/tb.f" ]; then
    echo "FAIL $label: no testbench file list $dir/tb.f"
    fail=1
    continue
  fi
  out=$build/$unit${variant:++$variant}
  run_dir=$out${case_name:+/$case_name}
  mkdir -p "$run_dir"
  top=$(sed -n 's/^\/\/ *top: *//p' "$dir/tb.f" | head -1)
  top=${top:-tb_itz_$unit}
  if [ -z "${built[$unit$variant]:-}" ] && [ "${SKIP_BUILD:-0}" != 1 ]; then
    echo "== $unit${variant:++$variant}: build"
    gen_dir=$out/gen
    mkdir -p "$gen_dir"
    if grep -q "itz_ram_rbw_sva.sv" "$dir/tb.f" &&
        ! python3 scripts/gen_ram_rbw_list.py "$gen_dir/itz_ram_rbw_list.svh" > "$out/gen.log" 2>&1; then
      echo "FAIL $label: RAM read-before-write list (see $out/gen.log)"
      tail -5 "$out/gen.log"
      fail=1
      continue
    fi
    cov_flags=""
    if [ "${COVERAGE:-0}" = 1 ]; then
      cov_flags="--coverage-line --coverage-user dv/coverage.vlt"
      [ "$variant" = points ] && cov_flags="--coverage-user dv/coverage.vlt"
    fi
    # Split the top-level model into small files and functions so that they compile side by side.
    # One grouped file held a 12,000-line function that took over 20 minutes at -Os.
    split_flags=""
    [ "$top" = tb_itz_gnss ] && split_flags="--output-groups 0 --output-split 5000 --output-split-cfuncs 2000"
    # CPU seconds of the build (Verilator and the C++ compiler), from the shell's timer of child processes
    # Macros from RTL_DEFINES (for example RTL_DEFINES=ITZ_FA_SLOTS=2), best with a BUILD folder of their own
    define_flags=""
    for define in ${RTL_DEFINES:-}; do
      define_flags="$define_flags -D$define"
    done
    build_status=0
    TIMEFORMAT="%U %S"
    { time verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $cov_flags $define_flags \
        -I"$rtl_root" -I"$dir" -Idv/sva -I"$gen_dir" -O2 --x-assign unique --x-initial unique \
        $(scripts/filelist.sh "$dir/tb.f" | sed "s#^rtl/#$rtl_root/#") --top-module "$top" \
        -Mdir "$out/obj" -j "${VERILATOR_JOBS:-$(nproc)}" $split_flags -MAKEFLAGS "-f $(pwd)/scripts/verilator_tb.mk" \
        > "$out/build.log" 2>&1 || build_status=1; } 2> "$out/build_cpu.txt"
    if [ $build_status -ne 0 ]; then
      echo "FAIL $label: build (see $out/build.log)"
      grep -m 20 "%Error" "$out/build.log"
      fail=1
      continue
    fi
    echo "MEASURE build_cpu_s $(awk '{printf "%.0f", $1 + $2}' "$out/build_cpu.txt")"
    built[$unit$variant]=1
  fi
  if [ "${BUILD_ONLY:-0}" = 1 ]; then
    echo "PASS $label: built"
    continue
  fi
  # Copy the vectors from VECTORS_FROM when it holds them, since they depend on the generator only
  if [ -f "$dir/gen_vectors.py" ] && [ -n "${VECTORS_FROM:-}" ]; then
    echo "== $label: copy vectors from $VECTORS_FROM"
    if ! grep -q "^PASS vectors" "$VECTORS_FROM/vectors.done" 2> /dev/null || ! cp -r "$VECTORS_FROM/." "$run_dir/"; then
      echo "FAIL $label: no vectors in $VECTORS_FROM"
      fail=1
      continue
    fi
  elif [ -f "$dir/gen_vectors.py" ]; then
    echo "== $label: generate vectors"
    gen_status=0
    TIMEFORMAT="%U %S"
    { time python3 "$dir/gen_vectors.py" "$run_dir" $case_name > "$run_dir/gen.log" 2>&1 || gen_status=1; } \
      2> "$run_dir/gen_cpu.txt"
    if [ $gen_status -ne 0 ]; then
      echo "FAIL $label: vector generation (see $run_dir/gen.log)"
      tail -20 "$run_dir/gen.log"
      fail=1
      continue
    fi
    echo "MEASURE vectors_cpu_s $(awk '{printf "%.0f", $1 + $2}' "$run_dir/gen_cpu.txt")"
    [ "${VECTORS_ONLY:-0}" = 1 ] && echo "PASS vectors" > "$run_dir/vectors.done"
  fi
  if [ "${VECTORS_ONLY:-0}" = 1 ]; then
    echo "PASS $label: vectors"
    continue
  fi
  echo "== $label: run"
  run_start=$(date +%s)
  args=$(sed -n 's/^\/\/ *args: *//p' "$dir/tb.f" | head -1)
  [ -n "$case_name" ] && args="$args +test=$case_name"
  args="$args ${RUN_ARGS:-}"
  obj=$(cd "$out/obj" && pwd)
  run_status=0
  TIMEFORMAT="%U %S"
  if [ "${STOP_AT_FIRST_FAIL:-0}" = 1 ]; then
    # Mutant runs: end the simulation at the first failing check that the testbench prints (its verdict is
    # then a failure, as it would be at the end of the run)
    { time (cd "$run_dir" && { timeout "${RUN_TIMEOUT:-7200}" "$obj/V$top" +vec_dir="$PWD" +verilator+rand+reset+2 \
        $args > run.log 2>&1 & sim=$!
      while kill -0 $sim 2> /dev/null; do
        if grep -q -m 1 -E "$FIRST_FAIL_PATTERN" run.log; then
          kill $sim 2> /dev/null
          echo "stopped at the first failing check" >> run.log
          break
        fi
        sleep 1
      done
      wait $sim; }) || run_status=$?; } 2> "$run_dir/run_cpu.txt"
  else
    { time (cd "$run_dir" && timeout "${RUN_TIMEOUT:-7200}" "$obj/V$top" +vec_dir="$PWD" +verilator+rand+reset+2 $args \
        > run.log 2>&1) || run_status=$?; } 2> "$run_dir/run_cpu.txt"
  fi
  if [ $run_status -eq 124 ]; then
    echo "FAIL $label: run timed out after ${RUN_TIMEOUT:-7200} s (see $run_dir/run.log)"
    fail=1
    continue
  elif [ $run_status -ne 0 ]; then
    echo "FAIL $label: run (see $run_dir/run.log)"
    tail -20 "$run_dir/run.log"
    fail=1
    continue
  fi
  echo "MEASURE run_wall_s $(( $(date +%s) - run_start ))"
  echo "MEASURE run_cpu_s $(awk '{printf "%.0f", $1 + $2}' "$run_dir/run_cpu.txt")"
  grep -E "^(MEASURE|MISS|KNOWN)" "$run_dir/run.log" | tail -40
  if grep -q "TEST PASSED" "$run_dir/run.log"; then
    echo "PASS $label"
  else
    echo "FAIL $label: no TEST PASSED line"
    tail -20 "$run_dir/run.log"
    fail=1
  fi
done
exit $fail
