"""Coverage summary: per-RTL-file line and branch figures from verilator_coverage's report,
hit counts of the checkers' cover properties from the merged data; exits 1 below the goal.
Usage: coverage_summary.py GOAL REPORT MERGED_DAT WAIVERS RTL_AND_CHECKER_FILES..."""
import os
import re
import sys

goal, report, merged, waivers = float(sys.argv[1]), *sys.argv[2:5]
rtl = [f for f in sys.argv[5:] if f.startswith("rtl/") and f.endswith(".v")]
checkers = [f for f in sys.argv[5:] if f.startswith("checkers/")]
ok = True

# Design-unit section of the hierarchical report: one module per RTL file, named as the file.
units, unit = {}, None
text = open(report).read()
for line in text[text.index("Design Unit Coverage Summary"):].splitlines()[1:]:
    m = re.match(r"    (\w+)\s*: *[\d.]+% *\( *(\d+)/ *(\d+)\)", line)
    if m and unit:
        units[unit][m[1]] = (int(m[2]), int(m[3]))
    elif re.match(r"  (\w+)$", line):
        unit = line.strip()
        units[unit] = {}

print(f"coverage: RTL line and branch coverage, goal {goal:g}% overall")
print(f"  {'file':32} {'line':>18} {'branch':>18}")
total = {"line": [0, 0], "branch": [0, 0]}
for path in rtl:
    figures = units.get(os.path.basename(path)[:-2], {})
    cells = []
    for kind in ("line", "branch"):
        hit, count = figures.get(kind, (0, 0))
        total[kind][0] += hit
        total[kind][1] += count
        cells.append(f"{100.0 * hit / count:5.1f}% ({hit:4}/{count:4})" if count else "no points")
    print(f"  {path:32} {cells[0]:>18} {cells[1]:>18}")
cells = []
for kind in ("line", "branch"):
    hit, count = total[kind]
    percent = 100.0 * hit / count if count else 0.0
    cells.append(f"{percent:5.1f}% ({hit:4}/{count:4})")
    if percent < goal:
        print(f"FAIL RTL {kind} coverage {percent:.1f}% is under the {goal:g}% goal")
        ok = False
print(f"  {'overall':32} {cells[0]:>18} {cells[1]:>18}")

# Cover properties: every one in the checkers' sources must be instrumented, and hit
# unless a waiver names its line or its label.
waived = []
for line in open(waivers):
    fields = line.split("#")[0].split()
    if len(fields) >= 3 and fields[0].startswith("checkers/"):
        first, _, last = fields[1].partition("-")
        if first.isdigit():
            waived.append((fields[0], int(first), int(last or first), None))
        else:
            waived.append((fields[0], 0, 0, fields[1]))
points = {}
for line in open(merged):
    m = re.match(r"C '(.*)' (\d+)$", line)
    if m:
        keys = dict(kv.split("\x02", 1) for kv in m[1].split("\x01") if kv)
        if keys.get("t") == "user" and keys["f"].startswith("checkers/"):
            where = (keys["f"], keys["o"])
            points[where] = (int(keys["l"]), points.get(where, (0, 0))[1] + int(m[2]))
declared = sum(len(re.findall(r"\bcover\s+property\b", re.sub(r"//.*", "", open(f).read())))
               for f in checkers)
if declared != len(points):
    print(f"FAIL {declared} cover properties in the checkers, {len(points)} instrumented")
    ok = False
hit = sum(1 for _, count in points.values() if count)
n_waived = 0
print(f"coverage: checker cover points hit {hit}/{len(points)}")
for (path, name), (lineno, count) in sorted(points.items()):
    is_waived = any(f == path and (a <= lineno <= b or label == name) for f, a, b, label in waived)
    n_waived += count == 0 and is_waived
    print(f"  {name:36} {path}:{lineno:<5} {count:10}{'  waived' if count == 0 and is_waived else ''}")
    if count == 0 and not is_waived:
        print(f"FAIL cover point {name} ({path}:{lineno}) never hit")
        ok = False
print(f"coverage: {n_waived} unhit cover points waived in {waivers}")
print("coverage: PASS" if ok else "coverage: FAIL")
sys.exit(0 if ok else 1)
