#!/usr/bin/env python3
# ============================================================================
# report.py : merge Verilator coverage and grade the RTL
# ============================================================================
"""usage: report.py TESTDIR OUTDIR RESULTS

TESTDIR is the output folder of run_tests.sh, whose coverage/ folder holds one
file per Verilator run named in verilator_runs.txt."""

import os
import re
import shlex
import subprocess
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
BRANCH_KINDS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}

here = os.path.dirname(os.path.abspath(__file__))
root = os.path.realpath(os.path.join(here, "..", ".."))
testdir, outdir, results_path = sys.argv[1:4]
os.makedirs(outdir, exist_ok=True)
verdicts = []
notes = []


def verdict(name, passed, text=""):
    verdicts.append(("PASS" if passed else "FAIL", name, text))


# Known issues, named as in run_tests.sh
known = set()
known_path = os.path.join(root, "dv", "known_issues.txt")
for text in open(known_path) if os.path.isfile(known_path) else []:
    if text.strip() and not text.startswith("#"):
        known.add(text.split()[0])

# ----------------------------------------------------------------------------
# One coverage file per Verilator run, merged
# ----------------------------------------------------------------------------
runs_path = os.path.join(testdir, "verilator_runs.txt")
runs = []
if os.path.isfile(runs_path):
    runs = [line.split()[0] for line in open(runs_path) if line.strip()]
inputs = [os.path.join(testdir, "coverage", name + ".dat") for name in runs]
# An empty file is what a run that died before writing leaves, so it counts
# as missing
def written(path):
    return os.path.isfile(path) and os.path.getsize(path) > 0


missing = [name for name, path in zip(runs, inputs) if not written(path)]
notes += ["no coverage file from " + name for name in missing]
verdict("coverage.runs", runs and not missing,
        "%d of %d runs" % (len(runs) - len(missing), len(runs)))
# A failing run stops before it writes its file, so files missing only from
# runs listed as known issues make this check known rather than failed
if runs and missing and all(name in known or name[:-3] in known for name in missing):
    known.add("coverage.runs")

merged = os.path.join(outdir, "merged.dat")
if os.path.exists(merged):
    os.remove(merged)
present = [path for path in inputs if written(path)]
merge = subprocess.run(["verilator_coverage", "--write", merged] + present,
                       capture_output=True, text=True)
merged_ok = bool(present) and merge.returncode == 0 and os.path.isfile(merged)
if not merged_ok:
    notes.append("merge failed: " + (merge.stderr.strip() or "no input"))

# ----------------------------------------------------------------------------
# Points of the merged file, summed over builds and instances
# ----------------------------------------------------------------------------
# verilator_coverage skips a line it cannot read, so the inputs are read too
record = re.compile(r"^C '(.*)' (\d+)$")
header = "# SystemC::Coverage-3"
unparsed = 0
for path in present:
    for text in open(path, errors="replace"):
        unparsed += not (record.match(text.rstrip("\n")) or text.startswith(header))

points = {}
for text in open(merged) if merged_ok else []:
    text = text.rstrip("\n")
    match = record.match(text)
    if not match:
        unparsed += not text.startswith(header)
        continue
    fields = dict(part.split("\x02", 1)
                  for part in match.group(1).split("\x01") if "\x02" in part)
    if not {"f", "l", "t", "o"} <= fields.keys():
        unparsed += 1
        continue
    path = os.path.relpath(os.path.realpath(os.path.join(root, fields["f"])), root)
    span = []
    for part in fields.get("S", fields["l"]).split(","):
        first, _, last = part.partition("-")
        span += range(int(first), int(last or first) + 1)
    key = (path, int(fields["l"]), fields.get("n", ""), fields["t"], fields["o"])
    count, _ = points.get(key, (0, span))
    points[key] = (count + int(match.group(2)), span)
verdict("coverage.merge", merged_ok and unparsed == 0 and bool(points),
        "%d points, %d lines unparsed" % (len(points), unparsed))

# ----------------------------------------------------------------------------
# Exclusions: FILE "FIRST" "LAST" REASON, from each line holding FIRST to the
# next line holding LAST
# ----------------------------------------------------------------------------
sources = {}


def source(path):
    if path not in sources:
        full = os.path.join(root, path)
        sources[path] = open(full).read().split("\n") if os.path.isfile(full) else []
    return sources[path]


excluded = set()
exclusions_path = os.path.join(here, "exclusions.txt")
exclusions_ok = os.path.isfile(exclusions_path)
for number, text in enumerate(open(exclusions_path) if exclusions_ok else [], 1):
    if not text.strip() or text.startswith("#"):
        continue
    words = shlex.split(text)
    body = source(words[0]) if len(words) > 3 else []
    hits = set()
    for start, line in enumerate(body):
        if words[1] in line:
            end = next((index for index in range(start, len(body))
                        if words[2] in body[index]), start)
            hits |= {(words[0], index + 1) for index in range(start, end + 1)}
    if not hits:
        exclusions_ok = False
        notes.append("exclusions.txt line %d matches no line or has no reason" % number)
    excluded |= hits
verdict("coverage.exclusions", exclusions_ok, "%d lines excluded" % len(excluded))

# ----------------------------------------------------------------------------
# Lines, branches and cover points per RTL file
# ----------------------------------------------------------------------------
table = {}
for (path, line, _, kind, comment), (count, span) in points.items():
    if not path.startswith("rtl/") and kind != "user":
        continue
    entry = table.setdefault(path, {"lines": {}, "branches": [0, 0], "covers": {}})
    if kind == "user":
        entry["covers"][comment] = entry["covers"].get(comment, 0) + count
        continue
    if (path, line) in excluded:
        continue
    for number in span:
        if (path, number) not in excluded:
            entry["lines"][number] = entry["lines"].get(number, 0) + count
    if comment in BRANCH_KINDS:
        entry["branches"][0] += count > 0
        entry["branches"][1] += 1

# Cover points come from the sources, so a point in no build counts as missed
for folder, _, names in os.walk(os.path.join(root, "rtl")):
    for name in names:
        path = os.path.relpath(os.path.join(folder, name), root)
        for body in source(path):
            match = re.match(r"\s*`GSW_COVER\((\w+)", body)
            if match:
                entry = table.setdefault(path, {"lines": {}, "branches": [0, 0],
                                                "covers": {}})
                entry["covers"].setdefault(match.group(1), 0)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


rows = []
totals = [0, 0, 0, 0, 0, 0]
for path in sorted(table):
    entry = table[path]
    counts = [sum(count > 0 for count in entry["lines"].values()), len(entry["lines"]),
              entry["branches"][0], entry["branches"][1],
              sum(count > 0 for count in entry["covers"].values()), len(entry["covers"])]
    totals = [total + count for total, count in zip(totals, counts)]
    rows.append((path, counts))
    notes += ["cover point not hit: %s %s" % (path, name)
              for name, count in sorted(entry["covers"].items()) if count == 0]
rows.append(("Total", totals))

line_percent = percent(totals[0], totals[1])
branch_percent = percent(totals[2], totals[3])
verdict("coverage.line", totals[1] and line_percent >= LINE_TARGET,
        "%.1f%% of %d lines (target %.0f%%)" % (line_percent, totals[1], LINE_TARGET))
verdict("coverage.branch", totals[3] and branch_percent >= BRANCH_TARGET,
        "%.1f%% of %d branches (target %.0f%%)" % (branch_percent, totals[3], BRANCH_TARGET))
verdict("coverage.cover", totals[5] > 0 and totals[4] == totals[5],
        "%d of %d cover points hit" % (totals[4], totals[5]))

# ----------------------------------------------------------------------------
# Table, uncovered lines and verdicts
# ----------------------------------------------------------------------------
with open(os.path.join(outdir, "files.txt"), "w") as table_file:
    table_file.write("%-40s %15s %7s %15s %7s %9s\n"
                     % ("File", "Lines", "%", "Branches", "%", "Covers"))
    for path, counts in rows:
        table_file.write("%-40s %7d/%-7d %6.1f%% %7d/%-7d %6.1f%% %4d/%-4d\n"
                         % (path, counts[0], counts[1], percent(counts[0], counts[1]),
                            counts[2], counts[3], percent(counts[2], counts[3]),
                            counts[4], counts[5]))

with open(os.path.join(outdir, "uncovered.txt"), "w") as uncovered:
    for path in sorted(table):
        lines = sorted(number for number, count in table[path]["lines"].items()
                       if count == 0)
        if lines:
            uncovered.write("%s lines %s\n" % (path, " ".join(map(str, lines))))
    for (path, line, _, kind, comment), (count, _) in sorted(points.items()):
        if (path.startswith("rtl/") and count == 0 and comment in BRANCH_KINDS
                and (path, line) not in excluded):
            uncovered.write("%s branch %d %s\n" % (path, line, comment))
    uncovered.writelines(note + "\n" for note in notes)

verdicts = [("KNOWN" if state == "FAIL" and name in known else state, name, text)
            for state, name, text in verdicts]
os.makedirs(os.path.dirname(results_path), exist_ok=True)
with open(results_path, "w") as results:
    results.writelines("%s %s %s\n" % entry for entry in verdicts)
print(open(os.path.join(outdir, "files.txt")).read().rstrip())
print("\n".join(notes[:20]))
print(open(results_path).read().rstrip())
sys.exit(any(state == "FAIL" for state, _, _ in verdicts))
