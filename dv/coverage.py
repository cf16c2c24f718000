#!/usr/bin/env python3
# Coverage merge and check

import pathlib
import re
import shutil
import subprocess
import sys

TARGET = 90.0
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY = re.compile(r"^\s+(line|branch)\s+:\s+[\d.]+% \(\s*(\d+)/\s*(\d+)\)$")
PLAN_POINT = re.compile(r"``(cov_[a-z0-9_]+)``")

root = pathlib.Path(__file__).resolve().parent.parent
plan_file = root / "doc" / "verification.rst"
exclusion_file = root / "dv" / "coverage.vlt"
known_file = root / "dv" / "known_issues.txt"
failures = []


def fail(message):
    print(f"coverage: FAIL: {message}")
    failures.append(message)


def finish():
    if failures:
        print(f"coverage: FAIL, {len(failures)} problems")
        sys.exit(1)
    print("coverage: PASS")
    sys.exit(0)


# Read every point of a data file, or None at the first line that does not parse
def read_points(path):
    points = []
    lines = path.read_text(errors="replace").splitlines()
    if not lines or lines[0] != HEADER:
        fail(f"{path} does not start with '{HEADER}'")
        return None
    for number, line in enumerate(lines[1:], start=2):
        match = POINT.match(line)
        if not match:
            fail(f"{path}:{number} cannot be parsed")
            return None
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, separator, value = item.partition("\x02")
            if not separator:
                fail(f"{path}:{number} has a field without a value")
                return None
            fields[key] = value
        for key in ("f", "l", "t", "o"):
            if key not in fields:
                fail(f"{path}:{number} has no '{key}' field")
                return None
        points.append((fields, int(match.group(2)), line))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


if len(sys.argv) != 3:
    print("usage: coverage.py TEST_BUILD_DIR OUTPUT_DIR")
    sys.exit(2)
tests_dir = pathlib.Path(sys.argv[1])
out_dir = pathlib.Path(sys.argv[2])
out_dir.mkdir(parents=True, exist_ok=True)

# Check the tool and the inputs
tool = shutil.which("verilator_coverage")
if not tool:
    fail("verilator_coverage is not on PATH")
    finish()
binary = tests_dir / "obj" / "shn_tb"
if not binary.is_file():
    fail(f"no testbench in {tests_dir}, run make test first")
    finish()
built = binary.stat().st_mtime

# Check every exclusion for a reason
reason = False
for number, line in enumerate(exclusion_file.read_text().splitlines(), start=1):
    text = line.strip()
    if text.startswith("//"):
        reason = True
    elif text.startswith("coverage_off") or text.startswith("coverage_on"):
        if not reason:
            fail(f"{exclusion_file.name}:{number} has no reason above it")
    elif text and text != "`verilator_config":
        fail(f"{exclusion_file.name}:{number} is neither a comment nor a coverage line")
    if not text:
        reason = False

# Find this build's tests and their data
results = sorted(tests_dir.glob("*.status"))
current = [status for status in results if status.stat().st_mtime >= built]
if len(current) < len(results):
    print(f"coverage: ignoring {len(results) - len(current)} results older than the testbench")
if not current:
    fail(f"no test results in {tests_dir} newer than the testbench, run make test first")
    finish()
data_files = []
for status in current:
    data = status.with_suffix(".dat")
    if not data.is_file() or data.stat().st_size == 0 or data.stat().st_mtime < built:
        fail(f"no coverage data for {status.stem}, which ended with status "
             f"{status.read_text().strip()}")
    else:
        data_files.append(data)
print(f"coverage: reading {len(data_files)} data files of {len(current)} tests in {tests_dir}")
for data in data_files:
    read_points(data)
if failures:
    finish()

# Merge the tests
merged = out_dir / "merged.dat"
print(f"coverage: merging into {merged}")
run = subprocess.run([tool, "--write", str(merged)] + [str(data) for data in data_files],
                     capture_output=True, text=True)
if run.returncode != 0 or not merged.is_file():
    fail(f"verilator_coverage --write ended with {run.returncode}: {run.stderr.strip()}")
    finish()
points = read_points(merged)
if points is None:
    finish()

# Split RTL lines and branches from cover points
rtl_lines = []
per_file = {}
cover_points = {}
outside = 0
for fields, count, line in points:
    kind = fields["t"]
    source = fields["f"]
    if kind == "user":
        cover_points[fields["o"]] = cover_points.get(fields["o"], 0) + count
    elif (kind in ("line", "branch") and source.startswith("rtl/")
          and not source.endswith("_checker.sv")):
        rtl_lines.append(line)
        totals = per_file.setdefault(source, {"line": [0, 0], "branch": [0, 0]})
        totals[kind][1] += 1
        totals[kind][0] += count > 0
    else:
        outside += 1
if outside:
    print(f"coverage: {outside} points outside the RTL are not counted")
rtl_data = out_dir / "rtl.dat"
rtl_data.write_text("\n".join([HEADER] + rtl_lines) + "\n")

# Annotate the RTL and read the summary
annotate = out_dir / "annotate"
print(f"coverage: annotating the RTL into {annotate}")
run = subprocess.run([tool, "--annotate", str(annotate), "--annotate-min", "1", str(rtl_data)],
                     capture_output=True, text=True, cwd=root)
summary = {}
for line in run.stdout.splitlines():
    match = SUMMARY.match(line)
    if match:
        summary[match.group(1)] = (int(match.group(2)), int(match.group(3)))
if run.returncode != 0 or set(summary) != {"line", "branch"}:
    fail(f"verilator_coverage --annotate ended with {run.returncode} without a line and branch "
         f"summary: {run.stderr.strip()}")
    finish()

# Compare the summary with the points read
for kind in ("line", "branch"):
    counted = (sum(totals[kind][0] for totals in per_file.values()),
               sum(totals[kind][1] for totals in per_file.values()))
    if counted != summary[kind] or counted[1] == 0:
        fail(f"{kind} summary {summary[kind]} does not match the {counted} points read")
if failures:
    finish()

# Print the figures against the target
missed = []
for kind, name in (("line", "lines"), ("branch", "branches")):
    hit, total = summary[kind]
    figure = percent(hit, total)
    verdict = "met" if figure >= TARGET else "MISSED"
    print(f"coverage: RTL {name} {figure:.1f}% ({hit} of {total}), target {TARGET:.0f}%, {verdict}")
    if figure < TARGET:
        missed.append(f"{name} {figure:.1f}%")

# List the least covered files
print("coverage: least covered RTL files (lines, branches)")
ranked = sorted(per_file.items(),
                key=lambda item: percent(item[1]["line"][0] + item[1]["branch"][0],
                                         item[1]["line"][1] + item[1]["branch"][1]))
for source, totals in ranked[:10]:
    line_hit, line_total = totals["line"]
    branch_hit, branch_total = totals["branch"]
    print(f"  {source:36} {percent(line_hit, line_total):5.1f}% of {line_total:4}"
          f"  {percent(branch_hit, branch_total):5.1f}% of {branch_total:4}")

# Read the known issues
known = set()
if known_file.is_file():
    known = {line.split()[0] for line in known_file.read_text().splitlines() if line.strip()}

# Check the plan's cover points
# A cover point that no test reaches fails unless the known issues list it, as a failing test does.
plan = list(dict.fromkeys(PLAN_POINT.findall(plan_file.read_text()))) if plan_file.is_file() else []
if not plan:
    fail(f"no cover points found in {plan_file}")
print(f"coverage: {len(plan)} cover points in the plan, hits over all tests")
unhit = 0
for name in plan:
    if name not in cover_points:
        fail(f"cover point {name} is not in the data")
    elif cover_points[name] == 0 and name in known:
        print(f"  {name:36} 0, MISS listed in dv/known_issues.txt")
        unhit += 1
    elif cover_points[name] == 0:
        fail(f"cover point {name} was never hit")
        unhit += 1
    else:
        note = " (listed as a known issue, now hit)" if name in known else ""
        print(f"  {name:36} {cover_points[name]}{note}")
for name in sorted(set(cover_points) - set(plan)):
    fail(f"cover point {name} is not in the plan")
print(f"coverage: {len(plan) - unhit} of {len(plan)} cover points hit")

# Hold a missed figure against the known issues
if missed:
    if "coverage" in known:
        print(f"coverage: MISS of {', '.join(missed)} is listed in dv/known_issues.txt")
    else:
        fail(f"{', '.join(missed)} below the {TARGET:.0f}% target")
finish()
