#!/usr/bin/env python3
# =============================================================================
# coverage.py : test list under coverage, line, branch and cover points
# =============================================================================

import argparse
import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
COPIED = ("rtl", "dv", "doc", "scripts", "sw", "Makefile")
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# Tests that simulate no RTL add nothing and are left out of the coverage run,
# and so are the chain tests, whose three-chip build carries no coverage
# instrumentation.
NO_RTL = {"top_model_selftest", "sw_header"}
NO_COVERAGE_PREFIX = "chain_"


# =============================================================================
# Inputs
# =============================================================================


def read_exclusions(path):
    """Return [(file, first, last, reason)] from name<TAB>lines<TAB>reason rows."""
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or not fields[2].strip():
            raise ValueError(f"{path}:{number}: expected file<TAB>lines<TAB>reason")
        first, _, last = fields[1].partition("-")
        rows.append((fields[0].strip(), int(first), int(last or first), fields[2].strip()))
    return rows


def read_cover_points(path):
    """Return [(name, description, known reason or None)] of the cover points."""
    points = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) not in (2, 3) or not fields[1].strip():
            raise ValueError(f"{path}:{number}: expected name<TAB>description[<TAB>known: reason]")
        known = None
        if len(fields) == 3:
            if not fields[2].startswith("known: ") or not fields[2][7:].strip():
                raise ValueError(f"{path}:{number}: the third column must be 'known: reason'")
            known = fields[2][7:].strip()
        points.append((fields[0].strip(), fields[1].strip(), known))
    return points


def read_data(files):
    """Sum Verilator coverage points by (file, line, column, type, comment)."""
    points = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for path in files:
        for line in path.read_text(errors="replace").splitlines():
            if line.startswith("#"):
                continue
            match = pattern.match(line)
            if not match:
                raise ValueError(f"{path}: unparsed line: {line[:80]}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            key = (fields.get("f", ""), int(fields.get("l", "0")), fields.get("n", ""),
                   fields.get("t", ""), fields.get("page", ""), fields.get("o", ""))
            points[key] += int(match.group(2))
    return points


def read_harness_covers(files):
    """Sum the cover counters that the top-level harness writes."""
    counts = defaultdict(int)
    for path in files:
        for number, line in enumerate(path.read_text().splitlines(), 1):
            fields = line.split()
            if len(fields) != 2 or not fields[1].isdigit():
                raise ValueError(f"{path}:{number}: expected name count")
            counts[fields[0]] += int(fields[1])
    return counts


# =============================================================================
# Figures
# =============================================================================


def shipped(file_name):
    path = Path(file_name)
    try:
        relative = path.resolve().relative_to(TREE.resolve()) if path.is_absolute() else path
    except ValueError:
        return None
    text = str(relative)
    if text.startswith("rtl/") and not text.startswith("rtl/models/"):
        return text
    return None


def excluded(file_name, line, exclusions):
    return any(file_name == name and first <= line <= last for name, first, last, _ in exclusions)


def figures(points, exclusions):
    totals = {"line": [0, 0], "branch": [0, 0]}
    misses = []
    used = set()
    for (file_name, line, _, kind, _, comment), count in sorted(points.items()):
        name = shipped(file_name)
        if name is None or kind not in totals:
            continue
        if excluded(name, line, exclusions):
            used.add(name)
            continue
        totals[kind][0] += 1
        if count > 0:
            totals[kind][1] += 1
        else:
            misses.append(f"{name}:{line} {kind} {comment}")
    return totals, misses


# =============================================================================
# Main
# =============================================================================


def main():
    global TREE
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", default="build/cov")
    parser.add_argument("--jobs", default=str(os.cpu_count() or 2))
    parser.add_argument("names", nargs="*", help="tests to run, default all")
    args = parser.parse_args()

    work = Path(args.work).resolve()
    TREE = work / "tree"
    data = work / "data"
    shutil.rmtree(work, ignore_errors=True)
    data.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, TREE / name)
        else:
            shutil.copy2(source, TREE / name)

    # the copy keeps the coverage builds apart from the ordinary ones
    names = args.names
    if not names:
        listing = (ROOT / "dv/tests/tests.list").read_text().splitlines()
        names = [line.split("\t")[0] for line in listing
                 if line.strip() and not line.startswith("#")]
        names = [name for name in names
                 if name not in NO_RTL and not name.startswith(NO_COVERAGE_PREFIX)]
    environment = dict(os.environ, KQ_COVERAGE_DIR=str(data))
    run = subprocess.run(
        [sys.executable, "scripts/run_tests.py", "--logs", str(work / "logs"),
         "--jobs", args.jobs, *names],
        cwd=TREE, env=environment, capture_output=True, text=True)
    print(run.stdout, end="")
    tests_ok = run.returncode == 0

    checks = []
    checks.append(("test list under coverage", tests_ok, "" if tests_ok else "a test failed"))

    files = sorted(data.glob("*.dat"))
    if not files:
        print("FAIL coverage: no coverage data was written")
        print(f"0 passed, {len(checks) + 2} failed")
        return 1
    exclusions = read_exclusions(ROOT / "dv/coverage/exclusions.tsv")
    points = read_data(files)
    totals, misses = figures(points, exclusions)

    (work / "uncovered.txt").write_text("\n".join(misses) + "\n")
    for kind, target in (("line", LINE_TARGET), ("branch", BRANCH_TARGET)):
        total, hit = totals[kind]
        percent = 100.0 * hit / total if total else 0.0
        detail = f"{percent:.1f} % of {total} points, target {target:.0f} %"
        print(f"{kind} coverage: {detail}")
        checks.append((f"{kind} coverage", total > 0 and percent >= target, detail))

    # Cover points come from SVA cover statements (module/label) and from the
    # harness counters (name), and each one listed in the plan must be hit.
    user = defaultdict(int)
    for (_, _, _, kind, page, comment), count in points.items():
        if kind == "user":
            user[f"{page.removeprefix('v_user/')}/{comment}"] += count
    user.update(read_harness_covers(sorted(data.glob("*.cover"))))
    # A point listed as a known issue is reported but does not fail the run.
    known_unhit = []
    for name, description, known in read_cover_points(ROOT / "dv/coverage/cover_points.tsv"):
        count = user.get(name, 0)
        if count == 0 and known:
            known_unhit.append(f"KNOWN-UNHIT cover {name}: {description} ({known})")
            continue
        checks.append((f"cover {name}", count > 0, f"{count} hits, {description}"))

    passed = sum(1 for _, ok, _ in checks if ok)
    for name, ok, detail in checks:
        print(f"{'PASS' if ok else 'FAIL'} {name}: {detail}")
    for line in known_unhit:
        print(line)
    print(f"uncovered points listed in {work / 'uncovered.txt'}")
    print(f"{passed} passed, {len(checks) - passed} failed")
    return 0 if passed == len(checks) else 1


if __name__ == "__main__":
    sys.exit(main())
