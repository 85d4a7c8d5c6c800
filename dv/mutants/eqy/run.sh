#!/usr/bin/env bash
# Prove a surviving mutant equivalent with eqy
set -eu
cd "$(dirname "$0")/../../.."
id=$1
work=${BUILD:-build}/surv/eqy/$id
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
if [ -z "$row" ]; then
  echo "FAIL eqy $id: no row in dv/mutants/mutants.tsv"
  exit 1
fi
file=$(echo "$row" | cut -f3)
line=$(echo "$row" | cut -f4)
old=$(echo "$row" | cut -f6)
new=$(echo "$row" | cut -f7)

# Apply the fault to a copy
echo "== eqy $id: applying the fault to a copy of $file:$line"
rm -rf "$work"
mkdir -p "$work"
python3 - "$file" "$work/$(basename "$file")" "$line" "$old" "$new" <<'PY'
import sys
source, target, number, old, new = sys.argv[1], sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5]
lines = open(source).read().split("\n")
# Follow the statement when edits moved it, to its occurrence nearest the drawn line, as scripts/mutants.sh does
found = [index + 1 for index, text in enumerate(lines) if text.strip() == old]
if not found:
    sys.exit(f"{source} no longer holds the faulty statement")
number = min(found, key=lambda at: (abs(at - number), -at))
print(f"statement at line {number}")
lines[number - 1] = lines[number - 1].replace(old, new, 1)
open(target, "w").write("\n".join(lines))
PY

# Run the proof
echo "== eqy $id: running eqy"
if eqy -f -d "$work/eqy" "dv/mutants/eqy/$id/$id.eqy" > "$work/eqy.log" 2>&1 &&
  grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
  echo "PASS eqy $id: equivalent"
else
  tail -n 20 "$work/eqy.log"
  echo "FAIL eqy $id: not proved, see $work/eqy.log"
  exit 1
fi
