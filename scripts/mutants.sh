#!/usr/bin/env bash
# Apply each drawn fault to a copy of the RTL and run its test
set -u
cd "$(dirname "$0")/.."
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
known=dv/mutants/known.tsv
units=${MUTANT_UNITS:-all}
jobs=${MUTANT_JOBS:-$(nproc)}
root=${BUILD:-build}/mutants
export root
if [ ! -f "$table" ]; then
  echo "FAIL mutants: no table $table"
  exit 1
fi

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7 first=$8
  local work=$root/$id
  rm -rf "$work"
  mkdir -p "$work"
  # Wait for the build of the unit's first mutant, whose objects this build reuses
  if [ "$first" != "-" ]; then
    until [ -f "$root/$first/verdict" ] || grep -q -E "^(MEASURE build_cpu_s|FAIL)" "$root/$first/result.log" 2> /dev/null; do
      sleep 2
    done
  fi
  cp -r rtl "$work/rtl"
  local actual
  actual=$(sed -n "${line}p" "$work/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  # Follow the drawn text when edits moved it, to its occurrence nearest the drawn line (the later one on a tie)
  if [ "$actual" != "$old" ]; then
    local found
    found=$(awk -v want="$old" -v drawn="$line" '
      { t = $0; sub(/^[ \t]+/, "", t); sub(/[ \t]+$/, "", t)
        if (t == want) { d = NR - drawn; if (d < 0) d = -d; if (best == "" || d <= best) { best = d; at = NR } } }
      END { if (best != "") print at }' "$work/$file")
    if [ -z "$found" ]; then
      echo "gone" > "$work/verdict"
      return
    fi
    echo "$id moved from line $line to line $found of $file"
    line=$found
  fi
  python3 - "$work/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
lines[number - 1] = lines[number - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY
  # Reuse the Verilator runtime objects of the unmutated build, which do not depend on the RTL, reuse the
  # objects of the first build of the unit where the generated C++ is the same, and end the run at the first
  # failing check
  mkdir -p "$work/$test/obj"
  cp -p "$root/base/fe/obj"/verilated*.[od] "$work/$test/obj/" 2> /dev/null
  # Build with four jobs: at one job Verilator joins the generated files into one, which every fault changes
  OBJCACHE=$PWD/scripts/mutants_objcache.sh MUTANT_OBJCACHE=$cache RTL_ROOT=$work/rtl BUILD=$work VERILATOR_JOBS=4 \
    STOP_AT_FIRST_FAIL=1 VECTORS_FROM=$root/vectors/${test//:/_} scripts/run_tests.sh "$test" > "$work/result.log" 2>&1
  if grep -q "FAIL $test: build" "$work/result.log"; then
    echo "unbuilt" > "$work/verdict"
  elif grep -q "FAIL $test: run timed out" "$work/result.log"; then
    echo "timeout" > "$work/verdict"
  elif grep -q "^PASS $test" "$work/result.log"; then
    echo "survived" > "$work/verdict"
  else
    echo "killed" > "$work/verdict"
  fi
  rm -rf "$work/rtl" "$work/$test/obj"
}
export -f run_one

# Select the rows of the units in scope
selected=$root/selected.tsv
mkdir -p "$root"
: > "$selected"
while IFS=$'\t' read -r id unit file line kind old new test; do
  [ "$id" = "id" ] && continue
  if [ "$units" != "all" ] && ! echo " $units " | grep -q " $unit "; then
    continue
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$line" "$old" "$new" "$test" >> "$selected"
done < "$table"
# Compile the Verilator runtime once: its objects depend on the build flags only, not on the RTL or the
# testbench, so every mutant build reuses them (the smallest testbench, built unmutated)
BUILD=$root/base VERILATOR_JOBS=$jobs BUILD_ONLY=1 scripts/run_tests.sh fe > "$root/base.log" 2>&1 &
base_pid=$!

# Generate the vectors of each test once, every mutant of the unit copies them
echo "== mutants: vectors of $(cut -f7 "$selected" | sort -u | tr '\n' ' ')"
rm -rf "$root/vectors" "$root/vectors_work"
mkdir -p "$root/vectors"
cut -f7 "$selected" | sort -u | xargs -P "$jobs" -I{} bash -c \
  'test={}; name=${test//:/_}; BUILD=$root/vectors_work SKIP_BUILD=1 VECTORS_ONLY=1 scripts/run_tests.sh "$test" \
     > "$root/vectors_$name.log" 2>&1; echo "vectors of $test (exit $?)"'
while read -r test; do
  name=${test//:/_}
  unit=${test%%:*}
  case_name=""
  [ "$unit" != "$test" ] && case_name=${test#*:}
  [ -f "dv/tb/$unit/gen_vectors.py" ] || continue
  if ! grep -q "^PASS $test: vectors" "$root/vectors_$name.log"; then
    echo "FAIL mutants: vector generation of $test (see $root/vectors_$name.log)"
    tail -5 "$root/vectors_$name.log"
    exit 1
  fi
  mv "$root/vectors_work/$unit${case_name:+/$case_name}" "$root/vectors/$name"
  grep "^MEASURE vectors_cpu_s" "$root/vectors_$name.log"
done < <(cut -f7 "$selected" | sort -u)
wait $base_pid
echo "== mutants: $(wc -l < "$selected") rows, $jobs at a time"
# Longest unit tests first, so that the side-by-side run ends with short ones
by_unit=$root/by_unit.tsv
for unit in trk facq loop sync cacq host meas fft code rsmp fe; do
  awk -F'\t' -v unit="$unit" '$2 == unit' "$selected"
done > "$by_unit"
awk -F'\t' 'NR == FNR { seen[$1] = 1; next } !($1 in seen)' "$by_unit" "$selected" >> "$by_unit"

# Build one mutant of each unit first, then the others, which find most objects of their unit in the cache
order=$root/order.tsv
awk -F'\t' -v OFS='\t' '
  !($2 in first) { first[$2] = $1; print $0, "-"; next }
  { rest[++count] = $0 OFS first[$2] }
  END { for (i = 1; i <= count; i++) print rest[i] }' "$by_unit" > "$order"
cache=$(cd "$root" && pwd)/objcache
export cache
rm -rf "$cache"
cut -f1 "$order" | while read -r id; do rm -rf "${root:?}/$id"; done
tr '\n' '\0' < "$order" | xargs -0 -P "$jobs" -I{} bash -c \
  'IFS=$'"'"'\t'"'"' read -r a b c d e f g h <<< "$1"; run_one "$a" "$b" "$c" "$d" "$e" "$f" "$g" "$h"' _ {}

# Summarize
killed=0
survived=0
unbuilt=0
waived=0
gone=0
fail=0
build_cpu=0
run_cpu=0
while IFS=$'\t' read -r id unit file line old new test; do
  cpu=$(sed -n 's/^MEASURE build_cpu_s //p' "$root/$id/result.log" 2> /dev/null)
  build_cpu=$((build_cpu + ${cpu:-0}))
  run_dir=$root/$id/${test%%:*}
  [ "$test" = "${test%%:*}" ] || run_dir=$run_dir/${test#*:}
  cpu=$(awk 'NF == 2 && $1 ~ /^[0-9.]+$/ { total += $1 + $2 } END { printf "%.0f", total }' \
    "$run_dir/run_cpu.txt" 2> /dev/null)
  run_cpu=$((run_cpu + ${cpu:-0}))
  verdict=$(cat "$root/$id/verdict" 2>/dev/null || echo "missing")
  case "$verdict" in
    killed) killed=$((killed + 1)); echo "$id killed by $test" ;;
    survived)
      if [ -f "$waivers" ] && grep -q "^$id	" "$waivers"; then
        waived=$((waived + 1))
        echo "$id survived, waived: $(grep "^$id	" "$waivers" | cut -f2)"
      elif [ -f "$known" ] && grep -q "^$id	" "$known"; then
        survived=$((survived + 1))
        echo "KNOWN mutant $id survived: $(grep "^$id	" "$known" | cut -f2)"
      else
        survived=$((survived + 1))
        echo "$id SURVIVED $test ($file:$line)"
        fail=1
      fi
      ;;
    unbuilt) unbuilt=$((unbuilt + 1)); echo "$id does not build (row to be replaced)"; fail=1 ;;
    gone) gone=$((gone + 1)); echo "$id line $file:$line no longer holds the drawn text"; fail=1 ;;
    timeout) echo "$id timed out, no verdict (a wall-clock time-out is not a kill)"; fail=1 ;;
    *) echo "$id no verdict"; fail=1 ;;
  esac
done < "$selected"
echo "MEASURE mutants_killed $killed"
echo "MEASURE mutants_survived $survived"
echo "MEASURE mutants_waived $waived"
echo "MEASURE mutants_not_built $unbuilt"
echo "MEASURE mutants_line_gone $gone"
echo "MEASURE mutants_build_cpu_s $build_cpu"
echo "MEASURE mutants_run_cpu_s $run_cpu"
exit $fail
