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
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local work=$root/$id
  rm -rf "$work"
  mkdir -p "$work"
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
  # Reuse the Verilator runtime objects of the unmutated build, which do not depend on the RTL, and end the
  # run at the first failing check
  mkdir -p "$work/$test/obj"
  cp -p "$root/base/fe/obj"/verilated*.[od] "$work/$test/obj/" 2> /dev/null
  RTL_ROOT=$work/rtl BUILD=$work VERILATOR_JOBS=1 STOP_AT_FIRST_FAIL=1 scripts/run_tests.sh "$test" \
    > "$work/result.log" 2>&1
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
BUILD=$root/base BUILD_ONLY=1 scripts/run_tests.sh fe > "$root/base.log" 2>&1
echo "== mutants: $(wc -l < "$selected") rows, $jobs at a time"
# Longest unit tests first, so that the side-by-side run ends with short ones
order=$root/order.tsv
for unit in trk facq loop sync cacq host meas fft code rsmp fe; do
  awk -F'\t' -v unit="$unit" '$2 == unit' "$selected"
done > "$order"
awk -F'\t' 'NR == FNR { seen[$1] = 1; next } !($1 in seen)' "$order" "$selected" >> "$order"
tr '\n' '\0' < "$order" | xargs -0 -P "$jobs" -I{} bash -c 'IFS=$'"'"'\t'"'"' read -r a b c d e f g <<< "$1"; run_one "$a" "$b" "$c" "$d" "$e" "$f" "$g"' _ {}

# Summarize
killed=0
survived=0
unbuilt=0
waived=0
gone=0
fail=0
while IFS=$'\t' read -r id unit file line old new test; do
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
exit $fail
