#!/usr/bin/env python3
"""Line and branch coverage of the RTL and the test plan cover points."""
import os
import re
import sys
hit = total = 0
branch_hit = branch_total = 0
files = {}
current = None
for line in open(sys.argv[1]):
    line = line.strip()
    if line.startswith("SF:"):
        current = line[3:] if "/rtl/" in "/" + line[3:] or line[3:].startswith("rtl/") else None
    elif current and line.startswith("DA:"):
        count = int(line.split(",")[1])
        files.setdefault(current, [0, 0])
        files[current][1] += 1
        files[current][0] += count > 0
    elif current and line.startswith("BRDA:"):
        taken = line.split(",")[3]
        branch_total += 1
        branch_hit += taken not in ("-", "0")
for name, (h, t) in sorted(files.items()):
    hit += h
    total += t
    print(f"{100.0 * h / max(t, 1):6.1f}%  {h:5d}/{t:<5d} {name}")
line_pct = 100.0 * hit / max(total, 1)
print(f"MEASURE rtl_line_coverage {line_pct:.1f}")
coverage_fail = 0
if line_pct < 90.0:
    print("FAIL coverage: RTL line coverage is below the 90% target")
    coverage_fail = 1
if branch_total:
    branch_pct = 100.0 * branch_hit / branch_total
    print(f"MEASURE rtl_branch_coverage {branch_pct:.1f}")
    if branch_pct < 90.0:
        print("FAIL coverage: RTL branch coverage is below the 90% target")
        coverage_fail = 1
else:
    print("FAIL coverage: no branch coverage in the data")
    coverage_fail = 1

# Sum the test plan cover points over every test's coverage data
known = {}
known_path = os.path.join(os.path.dirname(__file__), "..", "dv", "sva", "cover_known.tsv")
if os.path.exists(known_path):
    for row in open(known_path):
        if row.strip() and not row.startswith("#"):
            name, reason = row.rstrip("\n").split("\t", 1)
            known[name] = reason
points = {}
for path in sys.argv[2:]:
    for row in open(path, errors="replace"):
        if not row.startswith("C '"):
            continue
        fields = dict(re.findall("\x01([a-z]+)\x02([^\x01']*)", row))
        if fields.get("t") != "user" or not fields.get("f", "").endswith("itz_cover.sv"):
            continue
        name = fields.get("o", "")
        points[name] = points.get(name, 0) + int(row.rsplit(" ", 1)[1])
cover_fail = 0
if not points:
    print("FAIL cover points: no cover point data in the coverage files")
    cover_fail = 1
for name, count in sorted(points.items()):
    print(f"MEASURE cover {name} {count}")
    if count == 0:
        if name in known:
            print(f"KNOWN cover {name}: {known[name]}")
        else:
            print(f"FAIL cover {name}: not reached by any test")
            cover_fail = 1
missed = sum(1 for count in points.values() if count == 0)
print(f"MEASURE cover_points_reached {len(points) - missed}/{len(points)}")
sys.exit(cover_fail or coverage_fail)
